// Interpolator FIR lane
`include "wp_defs.vh"

module wp_interp_lane (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    band,
    input  wire                    s_valid,
    input  wire [             1:0] s_offset,
    input  wire [             5:0] s_phase,
    input  wire [`WP_SMP_W*12-1:0] s_window,
    input  wire [             4:0] s_erase,
    output wire                    m_valid,
    output wire [   `WP_SMP_W-1:0] m_data,
    output wire                    m_erase
);

  localparam SMP_W = `WP_SMP_W;
  localparam TAPS = 8;
  localparam COEF_W = 10;
  localparam PROD_W = 18;
  localparam PAIR_W = 19;
  localparam HALF_W = 20;
  localparam ACC_W = 21;
  localparam FRAC = 8;
  localparam [ACC_W-1:0] ROUND = 21'd128;

  // Select taps and look up coefficients
  wire [COEF_W*TAPS-1:0] coef;

  wp_interp_coef u_coef (
      .band (band),
      .phase(s_phase),
      .coef (coef)
  );

  reg [SMP_W*TAPS-1:0] taps_next;

  integer q;

  always @(*) begin
    for (q = 0; q < TAPS; q = q + 1) begin
      case (s_offset)
        2'd0: taps_next[q*SMP_W+:SMP_W] = s_window[(q+1)*SMP_W+:SMP_W];
        2'd1: taps_next[q*SMP_W+:SMP_W] = s_window[(q+2)*SMP_W+:SMP_W];
        2'd2: taps_next[q*SMP_W+:SMP_W] = s_window[(q+3)*SMP_W+:SMP_W];
        default: taps_next[q*SMP_W+:SMP_W] = s_window[(q+4)*SMP_W+:SMP_W];
      endcase
    end
  end

  wire [            3:0] erase_pairs = s_erase[3:0] | s_erase[4:1];

  reg  [ SMP_W*TAPS-1:0] taps_reg;
  reg  [COEF_W*TAPS-1:0] coef_reg;
  reg                    erase1_reg;
  reg                    valid1_reg;

  always @(posedge clk) begin
    taps_reg   <= taps_next;
    coef_reg   <= coef;
    erase1_reg <= erase_pairs[s_offset];
  end

  // Multiply
  reg [PROD_W*TAPS-1:0] prod_reg;
  reg                   erase2_reg;
  reg                   valid2_reg;

  genvar g;

  generate
    for (g = 0; g < TAPS; g = g + 1) begin : g_tap
      wire signed [COEF_W-1:0] weight = coef_reg[g*COEF_W+:COEF_W];
      wire signed [ SMP_W-1:0] sample = taps_reg[g*SMP_W+:SMP_W];
      wire signed [PROD_W-1:0] product = weight * sample;

      always @(posedge clk) begin
        prod_reg[g*PROD_W+:PROD_W] <= product;
      end
    end
  endgenerate

  always @(posedge clk) begin
    erase2_reg <= erase1_reg;
  end

  // Sum pairs
  reg [PAIR_W*4-1:0] pair_reg;
  reg                erase3_reg;
  reg                valid3_reg;

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_pair
      wire signed [PAIR_W-1:0] low = {prod_reg[2*g*PROD_W+PROD_W-1], prod_reg[2*g*PROD_W+:PROD_W]};
      wire signed [PAIR_W-1:0] high = {
        prod_reg[(2*g+1)*PROD_W+PROD_W-1], prod_reg[(2*g+1)*PROD_W+:PROD_W]
      };

      always @(posedge clk) begin
        pair_reg[g*PAIR_W+:PAIR_W] <= low + high;
      end
    end
  endgenerate

  always @(posedge clk) begin
    erase3_reg <= erase2_reg;
  end

  // Sum halves
  reg signed  [HALF_W-1:0] half_low_reg;
  reg signed  [HALF_W-1:0] half_high_reg;
  reg                      erase4_reg;
  reg                      valid4_reg;

  wire signed [HALF_W-1:0] pair0 = {pair_reg[PAIR_W-1], pair_reg[0+:PAIR_W]};
  wire signed [HALF_W-1:0] pair1 = {pair_reg[2*PAIR_W-1], pair_reg[PAIR_W+:PAIR_W]};
  wire signed [HALF_W-1:0] pair2 = {pair_reg[3*PAIR_W-1], pair_reg[2*PAIR_W+:PAIR_W]};
  wire signed [HALF_W-1:0] pair3 = {pair_reg[4*PAIR_W-1], pair_reg[3*PAIR_W+:PAIR_W]};

  always @(posedge clk) begin
    half_low_reg  <= pair0 + pair1;
    half_high_reg <= pair2 + pair3;
    erase4_reg    <= erase3_reg;
  end

  // Round and saturate
  // The fraction bits of the sum are dropped by the rounding shift.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ACC_W-1:0] total = {half_low_reg[HALF_W-1], half_low_reg}
                                  + {half_high_reg[HALF_W-1], half_high_reg} + ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ACC_W-FRAC-1:0] scaled = total[ACC_W-1:FRAC];
  reg [SMP_W-1:0] data_reg;
  reg erase5_reg;
  reg valid5_reg;

  always @(posedge clk) begin
    if (scaled > 13'sd127) begin
      data_reg <= 8'h7f;
    end else if (scaled < -13'sd128) begin
      data_reg <= 8'h80;
    end else begin
      data_reg <= scaled[SMP_W-1:0];
    end
    erase5_reg <= erase4_reg;
  end

  // Valid chain
  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
      valid2_reg <= 1'b0;
      valid3_reg <= 1'b0;
      valid4_reg <= 1'b0;
      valid5_reg <= 1'b0;
    end else begin
      valid1_reg <= s_valid;
      valid2_reg <= valid1_reg;
      valid3_reg <= valid2_reg;
      valid4_reg <= valid3_reg;
      valid5_reg <= valid4_reg;
    end
  end

  assign m_valid = valid5_reg;
  assign m_data  = data_reg;
  assign m_erase = erase5_reg;

endmodule
