// Sync-mark reference response
`include "wp_defs.vh"

module wp_frame_ref #(
    parameter [3:0] HISTORY = 4'b0000
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     load,
    input  wire [   `WP_SYNC_W-1:0] mark,
    input  wire [ `WP_TARGET_W-1:0] target,
    input  wire [              2:0] tol,
    output wire [`WP_SYNC_W*15-1:0] ref_booth,
    output wire [             20:0] ref_offset,
    output wire [             21:0] threshold
);

  localparam integer MARK_W = `WP_SYNC_W;
  localparam integer GW = `WP_TAP_W;
  localparam integer TAPS = 5;
  localparam integer BITS = MARK_W + TAPS - 1;
  localparam integer REF_W = 9;
  localparam integer MAG_W = 8;
  localparam integer SQ_W = 17;
  localparam integer PART_W = SQ_W + 2;
  localparam integer ENERGY_W = SQ_W + 2;
  localparam integer THR_W = 22;
  localparam integer GROUPS = 4;
  localparam integer DIGITS = (REF_W + 1) / 2;
  localparam integer DIGIT_W = 3;
  localparam integer OFFSET_W = 21;
  localparam integer ROW_BIAS = 1 << (REF_W - 1);
  localparam integer WEIGHT_SUM = ((1 << (2 * DIGITS)) - 1) / 3;
  localparam integer ROWS_BIAS = ROW_BIAS * MARK_W * WEIGHT_SUM;


  // Written bits, the four history bits first
  wire [BITS-1:0] bits;

  genvar gi;
  generate
    for (gi = 0; gi < MARK_W; gi = gi + 1) begin : g_bits
      assign bits[TAPS-1+gi] = mark[MARK_W-1-gi];
    end
    for (gi = 0; gi < TAPS - 1; gi = gi + 1) begin : g_history
      assign bits[gi] = HISTORY[TAPS-2-gi];
    end
  endgenerate

  // Target response of every mark bit
  wire signed [REF_W-1:0] tap [  0:TAPS-1];
  wire signed [REF_W-1:0] resp[0:MARK_W-1];

  generate
    for (gi = 0; gi < TAPS; gi = gi + 1) begin : g_tap
      assign tap[gi] = {{(REF_W - GW) {target[gi*GW+GW-1]}}, target[gi*GW+:GW]};
    end
    for (gi = 0; gi < MARK_W; gi = gi + 1) begin : g_resp
      localparam integer K = gi + TAPS - 1;
      wire signed [REF_W-1:0] term0 = bits[K] ? tap[0] : -tap[0];
      wire signed [REF_W-1:0] term1 = bits[K-1] ? tap[1] : -tap[1];
      wire signed [REF_W-1:0] term2 = bits[K-2] ? tap[2] : -tap[2];
      wire signed [REF_W-1:0] term3 = bits[K-3] ? tap[3] : -tap[3];
      wire signed [REF_W-1:0] term4 = bits[K-4] ? tap[4] : -tap[4];

      assign resp[gi] = term0 + term1 + term2 + term3 + term4;
    end
  endgenerate

  // Radix-4 Booth digits of every response, {two, one, negative} each
  wire [MARK_W*DIGITS*DIGIT_W-1:0] booth;

  generate
    for (gi = 0; gi < MARK_W; gi = gi + 1) begin : g_booth
      wire [REF_W+1:0] value = {resp[gi][REF_W-1], resp[gi], 1'b0};
      genvar gd;
      for (gd = 0; gd < DIGITS; gd = gd + 1) begin : g_digit
        wire [2:0] triple = value[2*gd+:3];

        assign booth[(gi*DIGITS+gd)*DIGIT_W+:DIGIT_W] = {
          (triple[2] ^ triple[1]) & (triple[1] == triple[0]), triple[1] ^ triple[0], triple[2]
        };
      end
    end
  endgenerate

  // Stage 1: response, its digits and the tolerance
  reg [         MARK_W*REF_W-1:0] resp_reg;
  reg [MARK_W*DIGITS*DIGIT_W-1:0] booth_reg;
  reg [                      3:0] scale_reg;

  always @(posedge clk) begin : p_load
    integer i;

    if (!rst_n) begin
      resp_reg  <= {(MARK_W * REF_W) {1'b0}};
      booth_reg <= {(MARK_W * DIGITS * DIGIT_W) {1'b0}};
      scale_reg <= 4'd8;
    end else if (load) begin
      for (i = 0; i < MARK_W; i = i + 1) resp_reg[i*REF_W+:REF_W] <= resp[i];
      booth_reg <= booth;
      scale_reg <= 4'd8 - {1'b0, tol};
    end
  end

  // Stage 2: squares and the offset of the score rows
  // Every digit row enters the correlator as an unsigned number with its sign
  // bit flipped, and a negative digit as a complement. The offset puts back
  // the row biases and the ones that the complements leave out.
  // These registers and the energy stages below carry no reset. They are
  // recomputed from the loaded response in every cycle.
  localparam [OFFSET_W-1:0] BIAS = ROWS_BIAS[OFFSET_W-1:0];

  reg  [    SQ_W-1:0] square_reg     [0:MARK_W-1];
  reg  [OFFSET_W-1:0] offset_reg;
  wire [OFFSET_W-1:0] negative_weight[0:MARK_W-1];
  reg  [OFFSET_W-1:0] negative_sum;

  generate
    for (gi = 0; gi < MARK_W; gi = gi + 1) begin : g_square
      wire [  REF_W-1:0] value = resp_reg[gi*REF_W+:REF_W];
      wire [  REF_W-1:0] negated = -value;
      /* verilator lint_off UNUSEDSIGNAL */
      // Square the magnitude as an unsigned 8-bit number, which a response of
      // at most 160 fits, to halve the sign handling of a signed multiply.
      wire [  REF_W-1:0] magnitude = value[REF_W-1] ? negated : value;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [2*MAG_W-1:0] product = magnitude[MAG_W-1:0] * magnitude[MAG_W-1:0];

      always @(posedge clk) begin
        square_reg[gi] <= {{(SQ_W - 2 * MAG_W) {1'b0}}, product};
      end
    end

    // Weigh each negative digit flag by its digit position
    for (gi = 0; gi < MARK_W; gi = gi + 1) begin : g_negative
      genvar gd;
      for (gd = 0; gd < OFFSET_W; gd = gd + 1) begin : g_bit
        if (gd % 2 == 0 && gd / 2 < DIGITS) begin : g_flag
          assign negative_weight[gi][gd] = booth_reg[(gi*DIGITS+gd/2)*DIGIT_W];
        end else begin : g_zero
          assign negative_weight[gi][gd] = 1'b0;
        end
      end
    end
  endgenerate

  always @* begin : p_negative
    integer i;

    negative_sum = {OFFSET_W{1'b0}};
    for (i = 0; i < MARK_W; i = i + 1) negative_sum = negative_sum + negative_weight[i];
  end

  always @(posedge clk) begin
    offset_reg <= negative_sum - BIAS;
  end

  // Stage 3: partial energies
  reg [PART_W-1:0] part_reg[0:GROUPS-1];

  always @(posedge clk) begin : p_part
    integer g;

    for (g = 0; g < GROUPS; g = g + 1) begin
      part_reg[g] <= {2'b00, square_reg[4*g]} + {2'b00, square_reg[4*g+1]} +
          {2'b00, square_reg[4*g+2]} + {2'b00, square_reg[4*g+3]};
    end
  end

  // Stage 4: energy
  reg [ENERGY_W-1:0] energy_reg;

  always @(posedge clk) begin
    energy_reg <= part_reg[0] + part_reg[1] + part_reg[2] + part_reg[3];
  end

  // Stage 5: threshold on eight times the score
  reg [THR_W-1:0] threshold_reg;

  always @(posedge clk) begin
    threshold_reg <= energy_reg * scale_reg;
  end

  assign ref_booth  = booth_reg;
  assign ref_offset = offset_reg;
  assign threshold  = threshold_reg;

endmodule
