// 16-state add-compare-select array
`include "wp_defs.vh"

module wp_acs #(
    parameter integer METRIC_W = 16,
    parameter integer BM_W     = 12
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           advance,
    input  wire                           clear,
    input  wire                           s_load,
    input  wire [         `WP_STATES-1:0] s_load_valid,
    input  wire                           s_step,
    input  wire [  4*`WP_STATES*BM_W-1:0] s_bm,
    input  wire [       2*`WP_STATES-1:0] s_enable,
    input  wire [         `WP_STATES-1:0] s_keep,
    output wire                           m_step,
    output wire [`WP_STATES*METRIC_W-1:0] m_metric,
    output wire [         `WP_STATES-1:0] m_valid,
    output wire [         `WP_STATES-1:0] m_decision,
    output wire [`WP_STATES*METRIC_W-1:0] m_diff,
    output wire [         `WP_STATES-1:0] m_both,
    output wire                           m_next_step
);

  localparam integer STATES = `WP_STATES;
  localparam integer BRANCHES = 2 * `WP_STATES;
  localparam integer DIFF_W = BM_W + 1;

  // Branch metric and difference stage
  reg  [2*BRANCHES*BM_W-1:0] bm_reg;
  reg  [       BRANCHES-1:0] enable_reg;
  reg  [4*STATES*DIFF_W-1:0] bm_diff_reg;
  reg                        step_reg;
  wire [4*STATES*DIFF_W-1:0] bm_diff_next;

  // Loop state
  reg  [STATES*METRIC_W-1:0] metric_reg;
  reg  [         STATES-1:0] valid_reg;
  reg  [         STATES-1:0] decision_reg;
  reg  [STATES*METRIC_W-1:0] diff_reg;
  reg  [         STATES-1:0] both_reg;
  reg                        out_step_reg;

  wire [STATES*METRIC_W-1:0] metric_next;
  wire [         STATES-1:0] valid_next;
  wire [         STATES-1:0] decision_next;
  wire [STATES*METRIC_W-1:0] diff_next;
  wire [         STATES-1:0] both_next;

  genvar t, c;

  // Precompute the four metric differences per state
  generate
    for (t = 0; t < STATES; t = t + 1) begin : g_diff
      for (c = 0; c < 4; c = c + 1) begin : g_combo
        // c[0] is the decision of predecessor a, c[1] that of predecessor b
        wire signed [  BM_W-1:0] bm_a = s_bm[((c%2)*BRANCHES+t)*BM_W+:BM_W];
        wire signed [  BM_W-1:0] bm_b = s_bm[((c/2)*BRANCHES+t+STATES)*BM_W+:BM_W];
        wire signed [DIFF_W-1:0] difference = {bm_b[BM_W-1], bm_b} - {bm_a[BM_W-1], bm_a};
        assign bm_diff_next[(t*4+c)*DIFF_W+:DIFF_W] = difference;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (advance) begin
      bm_reg      <= s_bm;
      enable_reg  <= s_enable;
      bm_diff_reg <= bm_diff_next;
    end
  end

  // Compare and select per state
  generate
    for (t = 0; t < STATES; t = t + 1) begin : g_state
      localparam integer PA = t / 2;
      localparam integer PB = t / 2 + STATES / 2;

      wire [METRIC_W-1:0] metric_a = metric_reg[PA*METRIC_W+:METRIC_W];
      wire [METRIC_W-1:0] metric_b = metric_reg[PB*METRIC_W+:METRIC_W];
      wire decision_a = decision_reg[PA];
      wire decision_b = decision_reg[PB];

      // Select branch metrics with the previous decisions
      wire [BM_W-1:0] bm_a = decision_a ? bm_reg[(BRANCHES+t)*BM_W+:BM_W] : bm_reg[t*BM_W+:BM_W];
      wire [BM_W-1:0] bm_b = decision_b ? bm_reg[(BRANCHES+t+STATES)*BM_W+:BM_W] :
          bm_reg[(t+STATES)*BM_W+:BM_W];
      wire [DIFF_W-1:0] bm_diff_0 = bm_diff_reg[(t*4+0)*DIFF_W+:DIFF_W];
      wire [DIFF_W-1:0] bm_diff_1 = bm_diff_reg[(t*4+1)*DIFF_W+:DIFF_W];
      wire [DIFF_W-1:0] bm_diff_2 = bm_diff_reg[(t*4+2)*DIFF_W+:DIFF_W];
      wire [DIFF_W-1:0] bm_diff_3 = bm_diff_reg[(t*4+3)*DIFF_W+:DIFF_W];
      wire [DIFF_W-1:0] bm_diff = decision_b ? (decision_a ? bm_diff_3 : bm_diff_2) :
          (decision_a ? bm_diff_1 : bm_diff_0);
      wire [METRIC_W-1:0] bm_diff_ext = {{(METRIC_W - DIFF_W) {bm_diff[DIFF_W-1]}}, bm_diff};

      // Form the candidates
      wire [METRIC_W-1:0] candidate_a = metric_a + {{(METRIC_W - BM_W) {bm_a[BM_W-1]}}, bm_a};
      wire [METRIC_W-1:0] candidate_b = metric_b + {{(METRIC_W - BM_W) {bm_b[BM_W-1]}}, bm_b};

      // Compress metric_b - metric_a + bm_diff to one carry chain
      wire [METRIC_W-1:0] not_a = ~metric_a;
      wire [METRIC_W-1:0] csa_sum = metric_b ^ not_a ^ bm_diff_ext;
      wire [METRIC_W-2:0] csa_carry = (metric_b[METRIC_W-2:0] & not_a[METRIC_W-2:0]) |
          (metric_b[METRIC_W-2:0] & bm_diff_ext[METRIC_W-2:0]) |
          (not_a[METRIC_W-2:0] & bm_diff_ext[METRIC_W-2:0]);
      wire [METRIC_W-1:0] compare = csa_sum + {csa_carry, 1'b1};

      // Fold valid flags and enables into the select
      wire valid_a = valid_reg[PA] & s_keep[PA] & enable_reg[t];
      wire valid_b = valid_reg[PB] & s_keep[PB] & enable_reg[t+STATES];
      wire pick_b = valid_b & (~valid_a | compare[METRIC_W-1]);

      assign decision_next[t] = pick_b;
      assign metric_next[t*METRIC_W+:METRIC_W] = pick_b ? candidate_b : candidate_a;
      assign valid_next[t] = valid_a | valid_b;
      assign diff_next[t*METRIC_W+:METRIC_W] = compare;
      assign both_next[t] = valid_a & valid_b;
    end
  endgenerate

  // Register the step results
  always @(posedge clk) begin
    if (advance) begin
      if (s_load) begin
        metric_reg   <= {(STATES * METRIC_W) {1'b0}};
        valid_reg    <= s_load_valid;
        decision_reg <= {STATES{1'b0}};
        diff_reg     <= {(STATES * METRIC_W) {1'b0}};
        both_reg     <= {STATES{1'b0}};
      end else if (step_reg) begin
        metric_reg   <= metric_next;
        valid_reg    <= valid_next;
        decision_reg <= decision_next;
        diff_reg     <= diff_next;
        both_reg     <= both_next;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      step_reg     <= 1'b0;
      out_step_reg <= 1'b0;
    end else if (advance) begin
      step_reg     <= s_step;
      out_step_reg <= step_reg & ~s_load;
    end
  end

  assign m_step     = out_step_reg;
  assign m_metric   = metric_reg;
  assign m_valid    = valid_reg;
  assign m_decision = decision_reg;
  assign m_diff     = diff_reg;
  assign m_both     = both_reg;

  // Step waiting in the difference stage, for the end mask
  assign m_next_step = step_reg;

endmodule
