// Equalizer target constants
`include "wp_defs.vh"

module wp_eq_const #(
    parameter integer HYPS = 4,
    parameter integer KW   = 18
) (
    input  wire                    clk,
    input  wire [`WP_TARGET_W-1:0] target,
    output wire [             7:0] coef_s0,
    output wire [            15:0] coef_s1,
    output wire [            31:0] coef_s2,
    output wire [   4*HYPS*KW-1:0] near_max,
    output wire [   4*HYPS*KW-1:0] near_min,
    output wire [        4*KW-1:0] cm01,
    output wire [        4*KW-1:0] cp01,
    output wire [        4*KW-1:0] cm23,
    output wire [        4*KW-1:0] cp23,
    output wire [        4*KW-1:0] far_low,
    output wire [        4*KW-1:0] far_cross,
    output wire [        4*KW-1:0] far_high
);

  localparam integer GW = `WP_TAP_W;
  localparam integer SW = 8;
  localparam integer PW = 16;


  // Unpack and widen target taps
  wire signed [SW-1:0] g[0:4];

  genvar gi;
  generate
    for (gi = 0; gi < 5; gi = gi + 1) begin : g_tap
      assign g[gi] = {{(SW - GW) {target[gi*GW+GW-1]}}, target[gi*GW+:GW]};
    end
  endgenerate

  // Stage 1: sample weights of the hypotheses with b0 = +1
  // These registers carry no reset. They are recomputed from the target in every cycle
  // and settle within six cycles, long before a beat can reach the detector after reset.
  reg signed [SW-1:0] s0_reg;
  reg signed [SW-1:0] s1_reg[0:1];
  reg signed [SW-1:0] s2_reg[0:HYPS-1];
  reg signed [SW-1:0] g_reg[0:4];

  always @(posedge clk) begin : p_loop_1
    integer q;

    s0_reg <= g[0];
    for (q = 0; q < 2; q = q + 1) begin
      s1_reg[q] <= (q != 0) ? g[1] + g[0] : g[1] - g[0];
    end
    for (q = 0; q < HYPS; q = q + 1) begin
      s2_reg[q] <= g[2] + (((q & 2) != 0) ? g[1] : -g[1]) + (((q & 1) != 0) ? g[0] : -g[0]);
    end
    for (q = 0; q < 5; q = q + 1) g_reg[q] <= g[q];
  end

  // Delay weights to meet their beat
  reg [ 7:0] s0_delay_reg;
  reg [15:0] s1_delay_reg;
  reg [31:0] s2_delay_reg;
  reg [ 7:0] s0_out_reg;
  reg [15:0] s1_out_reg;
  reg [31:0] s2_out_reg;

  always @(posedge clk) begin
    s0_delay_reg <= s0_reg;
    s1_delay_reg <= {s1_reg[1], s1_reg[0]};
    s2_delay_reg <= {s2_reg[3], s2_reg[2], s2_reg[1], s2_reg[0]};
    s0_out_reg   <= s0_delay_reg;
    s1_out_reg   <= s1_delay_reg;
    s2_out_reg   <= s2_delay_reg;
  end

  assign coef_s0 = s0_out_reg;
  assign coef_s1 = s1_out_reg;
  assign coef_s2 = s2_out_reg;

  // Widen stage 1 for the products
  wire signed [PW-1:0] gw[0:4];
  wire signed [PW-1:0] s0w;
  wire signed [PW-1:0] s1w[0:1];
  wire signed [PW-1:0] s2w[0:HYPS-1];

  genvar wi;
  generate
    for (wi = 0; wi < 5; wi = wi + 1) begin : g_gw
      assign gw[wi] = {{(PW - SW) {g_reg[wi][SW-1]}}, g_reg[wi]};
    end
    for (wi = 0; wi < 2; wi = wi + 1) begin : g_s1w
      assign s1w[wi] = {{(PW - SW) {s1_reg[wi][SW-1]}}, s1_reg[wi]};
    end
    for (wi = 0; wi < HYPS; wi = wi + 1) begin : g_s2w
      assign s2w[wi] = {{(PW - SW) {s2_reg[wi][SW-1]}}, s2_reg[wi]};
    end
  endgenerate
  assign s0w = {{(PW - SW) {s0_reg[SW-1]}}, s0_reg};

  // Stage 2: products of taps and weights
  reg signed [PW-1:0] g1s0_reg;
  reg signed [PW-1:0] g2s0_reg;
  reg signed [PW-1:0] g3s0_reg;
  reg signed [PW-1:0] g4s0_reg;
  reg signed [PW-1:0] g2s1_reg[0:1];
  reg signed [PW-1:0] g3s1_reg[0:1];
  reg signed [PW-1:0] g4s1_reg[0:1];
  reg signed [PW-1:0] g3s2_reg[0:HYPS-1];
  reg signed [PW-1:0] g4s2_reg[0:HYPS-1];
  reg signed [PW-1:0] sq_s0_reg;
  reg signed [PW-1:0] sq_s1_reg[0:1];
  reg signed [PW-1:0] sq_s2_reg[0:HYPS-1];

  always @(posedge clk) begin : p_loop_2
    integer q;

    g1s0_reg  <= gw[1] * s0w;
    g2s0_reg  <= gw[2] * s0w;
    g3s0_reg  <= gw[3] * s0w;
    g4s0_reg  <= gw[4] * s0w;
    sq_s0_reg <= s0w * s0w;
    for (q = 0; q < 2; q = q + 1) begin
      g2s1_reg[q]  <= gw[2] * s1w[q];
      g3s1_reg[q]  <= gw[3] * s1w[q];
      g4s1_reg[q]  <= gw[4] * s1w[q];
      sq_s1_reg[q] <= s1w[q] * s1w[q];
    end
    for (q = 0; q < HYPS; q = q + 1) begin
      g3s2_reg[q]  <= gw[3] * s2w[q];
      g4s2_reg[q]  <= gw[4] * s2w[q];
      sq_s2_reg[q] <= s2w[q] * s2w[q];
    end
  end

  // Widen stage 2 for the sums
  wire signed [KW-1:0] g1s0_w;
  wire signed [KW-1:0] g2s0_w;
  wire signed [KW-1:0] g3s0_w;
  wire signed [KW-1:0] g4s0_w;
  wire signed [KW-1:0] sq_s0_w;
  wire signed [KW-1:0] g2s1_w[0:1];
  wire signed [KW-1:0] g3s1_w[0:1];
  wire signed [KW-1:0] g4s1_w[0:1];
  wire signed [KW-1:0] sq_s1_w[0:1];
  wire signed [KW-1:0] g3s2_w[0:HYPS-1];
  wire signed [KW-1:0] g4s2_w[0:HYPS-1];
  wire signed [KW-1:0] sq_s2_w[0:HYPS-1];

  assign g1s0_w  = {{(KW - PW) {g1s0_reg[PW-1]}}, g1s0_reg};
  assign g2s0_w  = {{(KW - PW) {g2s0_reg[PW-1]}}, g2s0_reg};
  assign g3s0_w  = {{(KW - PW) {g3s0_reg[PW-1]}}, g3s0_reg};
  assign g4s0_w  = {{(KW - PW) {g4s0_reg[PW-1]}}, g4s0_reg};
  assign sq_s0_w = {{(KW - PW) {sq_s0_reg[PW-1]}}, sq_s0_reg};

  generate
    for (wi = 0; wi < 2; wi = wi + 1) begin : g_w1
      assign g2s1_w[wi]  = {{(KW - PW) {g2s1_reg[wi][PW-1]}}, g2s1_reg[wi]};
      assign g3s1_w[wi]  = {{(KW - PW) {g3s1_reg[wi][PW-1]}}, g3s1_reg[wi]};
      assign g4s1_w[wi]  = {{(KW - PW) {g4s1_reg[wi][PW-1]}}, g4s1_reg[wi]};
      assign sq_s1_w[wi] = {{(KW - PW) {sq_s1_reg[wi][PW-1]}}, sq_s1_reg[wi]};
    end
    for (wi = 0; wi < HYPS; wi = wi + 1) begin : g_w2
      assign g3s2_w[wi]  = {{(KW - PW) {g3s2_reg[wi][PW-1]}}, g3s2_reg[wi]};
      assign g4s2_w[wi]  = {{(KW - PW) {g4s2_reg[wi][PW-1]}}, g4s2_reg[wi]};
      assign sq_s2_w[wi] = {{(KW - PW) {sq_s2_reg[wi][PW-1]}}, sq_s2_reg[wi]};
    end
  endgenerate

  // Stage 3: feedback weights and hypothesis energies
  reg signed [KW-1:0] phi1_reg   [0:HYPS-1];
  reg signed [KW-1:0] phi2_reg   [0:HYPS-1];
  reg signed [KW-1:0] phi3_reg   [     0:1];
  reg signed [KW-1:0] phi4_reg;
  reg signed [KW-1:0] energy_reg [0:HYPS-1];
  reg signed [KW-1:0] dphi1_reg  [     0:1];
  reg signed [KW-1:0] dphi2_reg  [     0:1];
  reg signed [KW-1:0] denergy_reg[     0:1];

  always @(posedge clk) begin : p_loop_3
    integer q;

    phi4_reg <= g4s0_w;
    for (q = 0; q < 2; q = q + 1) begin
      phi3_reg[q]    <= g3s0_w + g4s1_w[q];
      dphi1_reg[q]   <= g3s2_w[2*q+1] - g3s2_w[2*q];
      dphi2_reg[q]   <= g4s2_w[2*q+1] - g4s2_w[2*q];
      denergy_reg[q] <= sq_s2_w[2*q+1] - sq_s2_w[2*q];
    end
    for (q = 0; q < HYPS; q = q + 1) begin
      phi1_reg[q]   <= g1s0_w + g2s1_w[q>>1] + g3s2_w[q];
      phi2_reg[q]   <= g2s0_w + g3s1_w[q>>1] + g4s2_w[q];
      energy_reg[q] <= sq_s0_w + sq_s1_w[q>>1] + sq_s2_w[q];
    end
  end

  // Stage 4: feedback partial sums over two past bits each
  reg signed [KW-1:0] near_reg     [0:HYPS*4-1];
  reg signed [KW-1:0] far_reg      [       0:7];
  reg signed [KW-1:0] dnear_reg    [       0:7];
  reg signed [KW-1:0] energy_d_reg [  0:HYPS-1];
  reg signed [KW-1:0] denergy_d_reg[       0:1];

  always @(posedge clk) begin : p_loop_4
    integer q;
    integer p;

    for (q = 0; q < HYPS; q = q + 1) begin
      for (p = 0; p < 4; p = p + 1) begin
        near_reg[4*q+p] <= (((p & 1) != 0) ? phi1_reg[q] : -phi1_reg[q]) +
            (((p & 2) != 0) ? phi2_reg[q] : -phi2_reg[q]);
      end
      energy_d_reg[q] <= energy_reg[q];
    end
    for (q = 0; q < 2; q = q + 1) begin
      for (p = 0; p < 4; p = p + 1) begin
        far_reg[4*q+p] <= (((p & 1) != 0) ? phi3_reg[q] : -phi3_reg[q]) +
            (((p & 2) != 0) ? phi4_reg : -phi4_reg);
        dnear_reg[4*q+p] <= (((p & 1) != 0) ? dphi1_reg[q] : -dphi1_reg[q]) +
            (((p & 2) != 0) ? dphi2_reg[q] : -dphi2_reg[q]);
      end
      denergy_d_reg[q] <= denergy_reg[q];
    end
  end

  // Stage 5: near thresholds per hypothesis, pair thresholds and far sums
  reg [4*HYPS*KW-1:0] near_max_reg;
  reg [4*HYPS*KW-1:0] near_min_reg;
  reg [     4*KW-1:0] cm01_reg;
  reg [     4*KW-1:0] cp01_reg;
  reg [     4*KW-1:0] cm23_reg;
  reg [     4*KW-1:0] cp23_reg;
  reg [     4*KW-1:0] far_low_reg;
  reg [     4*KW-1:0] far_cross_reg;
  reg [     4*KW-1:0] far_high_reg;

  always @(posedge clk) begin : p_loop_5
    integer q;
    integer p;

    for (q = 0; q < HYPS; q = q + 1) begin
      for (p = 0; p < 4; p = p + 1) begin
        near_max_reg[(q*4+p)*KW+:KW] <= (near_reg[4*q+p] <<< 1) + energy_d_reg[q];
        near_min_reg[(q*4+p)*KW+:KW] <= (near_reg[4*q+p] <<< 1) - energy_d_reg[q];
      end
    end
    for (p = 0; p < 4; p = p + 1) begin
      cm01_reg[p*KW+:KW] <= (dnear_reg[p] <<< 1) + denergy_d_reg[0];
      cp01_reg[p*KW+:KW] <= (dnear_reg[p] <<< 1) - denergy_d_reg[0];
      cm23_reg[p*KW+:KW] <= (dnear_reg[4+p] <<< 1) + denergy_d_reg[1];
      cp23_reg[p*KW+:KW] <= (dnear_reg[4+p] <<< 1) - denergy_d_reg[1];
      far_low_reg[p*KW+:KW] <= far_reg[p] <<< 2;
      far_cross_reg[p*KW+:KW] <= (far_reg[p] + far_reg[4+p]) <<< 1;
      far_high_reg[p*KW+:KW] <= far_reg[4+p] <<< 2;
    end
  end

  // Stage 6: far sums meet the detector one stage later
  reg [4*KW-1:0] far_low_d_reg;
  reg [4*KW-1:0] far_cross_d_reg;
  reg [4*KW-1:0] far_high_d_reg;

  always @(posedge clk) begin
    far_low_d_reg   <= far_low_reg;
    far_cross_d_reg <= far_cross_reg;
    far_high_d_reg  <= far_high_reg;
  end

  assign near_max  = near_max_reg;
  assign near_min  = near_min_reg;
  assign cm01      = cm01_reg;
  assign cp01      = cp01_reg;
  assign cm23      = cm23_reg;
  assign cp23      = cp23_reg;
  assign far_low   = far_low_d_reg;
  assign far_cross = far_cross_d_reg;
  assign far_high  = far_high_d_reg;

endmodule
