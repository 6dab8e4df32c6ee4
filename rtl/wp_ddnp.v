// Noise-predictive branch metric unit
`include "wp_defs.vh"

module wp_ddnp #(
    parameter integer SIDE_W = 1,
    parameter integer BM_W   = 12
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         advance,
    input  wire                         clear,
    input  wire [     `WP_TARGET_W-1:0] cfg_target,
    input  wire [       `WP_DDNP_W-1:0] cfg_ddnp,
    input  wire                         cfg_precode,
    input  wire                         s_step,
    input  wire [        `WP_SMP_W-1:0] s_sample,
    input  wire [        `WP_SMP_W-1:0] s_prev_sample,
    input  wire                         s_erase,
    input  wire [        `WP_LLR_W-1:0] s_apriori,
    input  wire [           SIDE_W-1:0] s_side,
    output wire                         m_step,
    output wire [4*`WP_STATES*BM_W-1:0] m_bm,
    output wire [           SIDE_W-1:0] m_side,
    output wire [`WP_DDNP_STAGES*SIDE_W-1:0] m_side_stages,
    output wire [  `WP_DDNP_STAGES-1:0] m_step_stages
);

  localparam integer BRANCHES = 2 * `WP_STATES;
  localparam integer CANDIDATES = 2 * BRANCHES;
  localparam integer STAGES = `WP_DDNP_STAGES;
  localparam integer IDEAL_W = 9;
  localparam integer ERROR_W = 10;
  localparam integer PRODUCT_W = 16;
  localparam integer WEIGHTED_W = 23;
  localparam integer SCALED_W = 8;
  localparam integer SQUARE_W = 14;
  localparam integer TAP_W = `WP_TAP_W;
  localparam integer SET_W = `WP_DDNP_SET_W;
  localparam integer WEIGHT_SHIFT = 9;
  localparam integer SQUARE_SHIFT = 4;
  localparam integer SCALED_MAX = 127;
  localparam integer SHIFTED_W = WEIGHTED_W - WEIGHT_SHIFT;
  localparam integer TERM_W = SQUARE_W - SQUARE_SHIFT;
  localparam signed [SHIFTED_W-1:0] SHIFTED_HIGH = SCALED_MAX[SHIFTED_W-1:0];
  localparam signed [SHIFTED_W-1:0] SHIFTED_LOW = -SHIFTED_HIGH;

  genvar j, z, i;

  // Ideal samples of the 32 branches
  reg [BRANCHES*IDEAL_W-1:0] ideal_reg;

  generate
    for (j = 0; j < BRANCHES; j = j + 1) begin : g_ideal
      wire signed [IDEAL_W-1:0] term[0:4];
      for (i = 0; i < 5; i = i + 1) begin : g_tap
        localparam integer BIT = (j >> i) % 2;
        wire signed [TAP_W-1:0] tap = cfg_target[i*TAP_W+:TAP_W];
        assign term[i] = (BIT != 0) ? {{(IDEAL_W - TAP_W) {tap[TAP_W-1]}}, tap} :
            -{{(IDEAL_W - TAP_W) {tap[TAP_W-1]}}, tap};
      end
      wire signed [IDEAL_W-1:0] ideal = term[0] + term[1] + term[2] + term[3] + term[4];
      always @(posedge clk) begin
        ideal_reg[j*IDEAL_W+:IDEAL_W] <= ideal;
      end
    end
  endgenerate

  // Step and sideband pipeline
  reg     [   STAGES-1:0] step_pipe_reg;
  reg     [   SIDE_W-1:0] side_pipe_reg   [0:STAGES-1];
  reg     [   STAGES-1:0] erase_pipe_reg;
  reg     [`WP_LLR_W-1:0] apriori_pipe_reg[0:STAGES-1];

  integer                 s;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      step_pipe_reg <= {STAGES{1'b0}};
    end else if (advance) begin
      step_pipe_reg <= {step_pipe_reg[STAGES-2:0], s_step};
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      side_pipe_reg[0]    <= s_side;
      erase_pipe_reg[0]   <= s_erase;
      apriori_pipe_reg[0] <= s_apriori;
      for (s = 1; s < STAGES; s = s + 1) begin
        side_pipe_reg[s]    <= side_pipe_reg[s-1];
        erase_pipe_reg[s]   <= erase_pipe_reg[s-1];
        apriori_pipe_reg[s] <= apriori_pipe_reg[s-1];
      end
    end
  end

  // Stage 1: errors against the ideal samples
  reg [BRANCHES*ERROR_W-1:0] error_now_reg;
  reg [BRANCHES*ERROR_W-1:0] error_prev_reg;

  generate
    for (j = 0; j < BRANCHES; j = j + 1) begin : g_error
      wire signed [IDEAL_W-1:0] ideal = ideal_reg[j*IDEAL_W+:IDEAL_W];
      wire signed [ERROR_W-1:0] ideal_ext = {ideal[IDEAL_W-1], ideal};
      wire signed [ERROR_W-1:0] now_ext = {
        {(ERROR_W - `WP_SMP_W) {s_sample[`WP_SMP_W-1]}}, s_sample
      };
      wire signed [ERROR_W-1:0] prev_ext = {
        {(ERROR_W - `WP_SMP_W) {s_prev_sample[`WP_SMP_W-1]}}, s_prev_sample
      };
      always @(posedge clk) begin
        if (advance) begin
          error_now_reg[j*ERROR_W+:ERROR_W]  <= now_ext - ideal_ext;
          error_prev_reg[j*ERROR_W+:ERROR_W] <= prev_ext - ideal_ext;
        end
      end
    end
  endgenerate

  // Stages 2 to 7 per candidate
  reg [CANDIDATES*BM_W-1:0] bm_reg;

  generate
    for (z = 0; z < 2; z = z + 1) begin : g_older
      for (j = 0; j < BRANCHES; j = j + 1) begin : g_branch
        localparam integer CAND = z * BRANCHES + j;
        localparam integer PREV = z * (BRANCHES / 2) + j / 2;
        localparam integer SET = j % 8;
        localparam integer LABEL_RAW = j % 2;
        localparam integer LABEL_PRE = (j % 2) ^ ((j / 2) % 2);

        wire signed [TAP_W-1:0] predictor = cfg_ddnp[SET*SET_W+:TAP_W];
        wire [TAP_W-1:0] weight = cfg_ddnp[SET*SET_W+TAP_W+:TAP_W];
        wire signed [TAP_W-1:0] bias = cfg_ddnp[SET*SET_W+2*TAP_W+:TAP_W];
        wire label = cfg_precode ? LABEL_PRE[0] : LABEL_RAW[0];

        reg signed [PRODUCT_W-1:0] predicted_reg;
        reg signed [PRODUCT_W-1:0] scaled_now_reg;
        reg signed [PRODUCT_W-1:0] noise_reg;
        reg signed [SHIFTED_W-1:0] weighted_reg;
        reg signed [SCALED_W-1:0] scaled_reg;
        reg [TERM_W-1:0] square_reg;

        // Predict from the previous error
        wire signed [ERROR_W-1:0] error_now = error_now_reg[j*ERROR_W+:ERROR_W];
        wire signed [ERROR_W-1:0] error_prev = error_prev_reg[PREV*ERROR_W+:ERROR_W];
        wire signed [PRODUCT_W-1:0] predicted = predictor * error_prev;
        wire signed [PRODUCT_W-1:0] scaled_now = {
          {(PRODUCT_W - ERROR_W - 5) {error_now[ERROR_W-1]}}, error_now, 5'd0
        };

        // Weight the prediction error
        wire signed [WEIGHTED_W-1:0] noise_ext = {
          {(WEIGHTED_W - PRODUCT_W) {noise_reg[PRODUCT_W-1]}}, noise_reg
        };
        wire signed [WEIGHTED_W-1:0] weight_ext = {{(WEIGHTED_W - TAP_W) {1'b0}}, weight};
        /* verilator lint_off UNUSEDSIGNAL */
        // The low product bits fall below the metric resolution
        wire signed [WEIGHTED_W-1:0] weighted = noise_ext * weight_ext;
        /* verilator lint_on UNUSEDSIGNAL */

        // Shift and saturate to the scaled error
        wire signed [SHIFTED_W-1:0] shifted = weighted_reg;
        wire too_high = (shifted > SHIFTED_HIGH);
        wire too_low = (shifted < SHIFTED_LOW);
        wire signed [SCALED_W-1:0] scaled = too_high ? SCALED_MAX[SCALED_W-1:0] :
            too_low ? -SCALED_MAX[SCALED_W-1:0] : shifted[SCALED_W-1:0];

        // Square
        /* verilator lint_off UNUSEDSIGNAL */
        // The low square bits fall below the metric resolution
        wire signed [SQUARE_W-1:0] square = scaled_reg * scaled_reg;
        /* verilator lint_on UNUSEDSIGNAL */

        // Add bias and a priori term
        wire signed [BM_W-1:0] noise_term = {{(BM_W - TERM_W) {1'b0}}, square_reg};
        wire signed [BM_W-1:0] bias_ext = {{(BM_W - TAP_W) {bias[TAP_W-1]}}, bias};
        wire signed [`WP_LLR_W-1:0] apriori = apriori_pipe_reg[5];
        wire signed [BM_W-1:0] apriori_term = label ? {
          {(BM_W - `WP_LLR_W - 2) {apriori[`WP_LLR_W-1]}}, apriori, 2'b00
        } : {BM_W{1'b0}};
        wire signed [BM_W-1:0] noise_bias = erase_pipe_reg[5] ? {BM_W{1'b0}} : noise_term + bias_ext;

        always @(posedge clk) begin
          if (advance) begin
            predicted_reg           <= predicted;
            scaled_now_reg          <= scaled_now;
            noise_reg               <= scaled_now_reg - predicted_reg;
            weighted_reg            <= weighted[WEIGHTED_W-1:WEIGHT_SHIFT];
            scaled_reg              <= scaled;
            square_reg              <= square[SQUARE_W-1:SQUARE_SHIFT];
            bm_reg[CAND*BM_W+:BM_W] <= noise_bias + apriori_term;
          end
        end
      end
    end
  endgenerate

  assign m_step = step_pipe_reg[STAGES-1];
  assign m_bm   = bm_reg;
  assign m_side = side_pipe_reg[STAGES-1];
  assign m_step_stages = step_pipe_reg;

  generate
    for (i = 0; i < STAGES; i = i + 1) begin : g_side_stage
      assign m_side_stages[i*SIDE_W+:SIDE_W] = side_pipe_reg[i];
    end
  endgenerate

endmodule
