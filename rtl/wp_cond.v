// Sample conditioning
`include "wp_defs.vh"

module wp_cond (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [`WP_ADC_BUS_W-1:0] adc_data,
    input  wire                     rgate,
    input  wire [  `WP_FECFG_W-1:0] fe_cfg,
    input  wire                     eq_base_valid,
    input  wire [   `WP_BASE_W-1:0] eq_base_error,
    output wire [   `WP_BEAT_W-1:0] cnd_data,
    output wire [    `WP_LANES-1:0] cnd_erase,
    output wire                     cnd_gate
);

  localparam LANES = `WP_LANES;
  localparam ADC_W = `WP_ADC_W;
  localparam SMP_W = `WP_SMP_W;
  localparam DC_W = 24;
  localparam DC_STEP_SHIFT = 12;
  localparam SUM_W = 10;
  localparam SQ_W = 15;
  localparam MRA_W = 6;
  localparam MRA_SHIFT = 14;
  localparam PROD_W = 22;
  localparam SHIFT_W = 4;
  localparam THR_W = 6;
  localparam EXT_W = 8;
  localparam BASE_W = `WP_BASE_W;
  localparam signed [DC_W+1:0] DC_MAX = (1 <<< (DC_W - 1)) - 1;
  localparam signed [DC_W+1:0] DC_MIN = -(1 <<< (DC_W - 1));

  // Settings fields
  /* verilator lint_off UNUSEDSIGNAL */
  // The settings record carries the fields of every front-end unit.
  wire [  `WP_FECFG_W-1:0] cfg = fe_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      SHIFT_W-1:0] cfg_dc_shift = cfg[`WP_F_DC_SHIFT_LSB+:SHIFT_W];
  wire [        MRA_W-1:0] cfg_mra = cfg[`WP_F_MRA_LSB+:MRA_W];
  wire [        THR_W-1:0] cfg_ta_thr = cfg[`WP_F_TA_THR_LSB+:THR_W];
  wire [        EXT_W-1:0] cfg_ta_ext = cfg[`WP_F_TA_EXT_LSB+:EXT_W];
  wire [      SHIFT_W-1:0] cfg_blc_shift = cfg[`WP_F_BLC_SHIFT_LSB+:SHIFT_W];

  // Input register
  reg  [`WP_ADC_BUS_W-1:0] adc_reg;
  reg                      gate0_reg;
  reg                      gate0_prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      adc_reg        <= {`WP_ADC_BUS_W{1'b0}};
      gate0_reg      <= 1'b0;
      gate0_prev_reg <= 1'b0;
    end else begin
      adc_reg        <= adc_data;
      gate0_reg      <= rgate;
      gate0_prev_reg <= gate0_reg;
    end
  end

  wire                          rise0 = gate0_reg & ~gate0_prev_reg;

  // DC correction
  reg signed  [       DC_W-1:0] dc_reg;
  reg         [SMP_W*LANES-1:0] b1_reg;
  reg                           gate1_reg;
  reg                           rise1_reg;
  wire        [SMP_W*LANES-1:0] b1_next;
  wire signed [      SMP_W-1:0] dc_offset = dc_reg[DC_W-1-:SMP_W];

  genvar g;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_dc
      wire signed [SMP_W-1:0] scaled = {adc_reg[g*ADC_W+:ADC_W], 2'b00};
      wire signed [SUM_W-1:0] corrected = {{2{scaled[SMP_W-1]}}, scaled} - {{2{dc_offset[SMP_W-1]}}, dc_offset};
      assign b1_next[g*SMP_W+:SMP_W] = sat8(corrected);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      b1_reg    <= {SMP_W * LANES{1'b0}};
      gate1_reg <= 1'b0;
      rise1_reg <= 1'b0;
    end else begin
      b1_reg    <= b1_next;
      gate1_reg <= gate0_reg;
      rise1_reg <= rise0;
    end
  end

  // Squares and pair sums
  reg        [ SQ_W*LANES-1:0] sq2_reg;
  reg        [SMP_W*LANES-1:0] b2_reg;
  reg signed [      SUM_W-1:0] pair2_low_reg;
  reg signed [      SUM_W-1:0] pair2_high_reg;
  reg                          gate2_reg;
  reg                          rise2_reg;
  wire       [ SQ_W*LANES-1:0] sq2_next;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_square
      assign sq2_next[g*SQ_W+:SQ_W] = square8(b1_reg[g*SMP_W+:SMP_W]);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      sq2_reg        <= {SQ_W * LANES{1'b0}};
      b2_reg         <= {SMP_W * LANES{1'b0}};
      pair2_low_reg  <= {SUM_W{1'b0}};
      pair2_high_reg <= {SUM_W{1'b0}};
      gate2_reg      <= 1'b0;
      rise2_reg      <= 1'b0;
    end else begin
      sq2_reg        <= sq2_next;
      b2_reg         <= b1_reg;
      pair2_low_reg  <= sext8(b1_reg[0+:SMP_W]) + sext8(b1_reg[SMP_W+:SMP_W]);
      pair2_high_reg <= sext8(b1_reg[2*SMP_W+:SMP_W]) + sext8(b1_reg[3*SMP_W+:SMP_W]);
      gate2_reg      <= gate1_reg;
      rise2_reg      <= rise1_reg;
    end
  end

  // Scale the baseline error
  // The error is scaled one stage ahead of the accumulator, with its own copy of the
  // setting, which keeps the shifter out of the accumulator loop.
  reg [SHIFT_W-1:0] blc_shift_reg;
  reg signed [DC_W-1:0] base_step_reg;
  wire [SHIFT_W-1:0] blc_shift_used = rise2_reg ? cfg_blc_shift : blc_shift_reg;
  wire signed [DC_W-1:0] base_scaled = {
    {(DC_W - BASE_W - DC_STEP_SHIFT) {eq_base_error[BASE_W-1]}},
    eq_base_error,
    {DC_STEP_SHIFT{1'b0}}
  };
  wire signed [DC_W-1:0] base_step = base_scaled >>> blc_shift_used;
  wire base_use = eq_base_valid && (blc_shift_used != {SHIFT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      blc_shift_reg <= {SHIFT_W{1'b0}};
      base_step_reg <= {DC_W{1'b0}};
    end else begin
      blc_shift_reg <= blc_shift_used;
      base_step_reg <= base_use ? base_step : {DC_W{1'b0}};
    end
  end

  // Asymmetry product and cycle sum
  reg        [      MRA_W-1:0] mra_reg;
  wire       [      MRA_W-1:0] mra_used = rise2_reg ? cfg_mra : mra_reg;
  reg        [SMP_W*LANES-1:0] corr3_reg;
  reg        [SMP_W*LANES-1:0] b3_reg;
  reg signed [      SUM_W-1:0] sum3_reg;
  reg                          gate3_reg;
  reg                          rise3_reg;
  wire       [SMP_W*LANES-1:0] corr3_next;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_asym
      wire signed [MRA_W-1:0] coefficient = mra_used;
      wire signed [SQ_W:0] square = {1'b0, sq2_reg[g*SQ_W+:SQ_W]};
      // The low product bits lie below the resolution of the correction.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [PROD_W-1:0] product = coefficient * square;
      /* verilator lint_on UNUSEDSIGNAL */
      assign corr3_next[g*SMP_W+:SMP_W] = product[MRA_SHIFT+:SMP_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      mra_reg   <= {MRA_W{1'b0}};
      corr3_reg <= {SMP_W * LANES{1'b0}};
      b3_reg    <= {SMP_W * LANES{1'b0}};
      sum3_reg  <= {SUM_W{1'b0}};
      gate3_reg <= 1'b0;
      rise3_reg <= 1'b0;
    end else begin
      mra_reg   <= mra_used;
      corr3_reg <= corr3_next;
      b3_reg    <= b2_reg;
      sum3_reg  <= pair2_low_reg + pair2_high_reg;
      gate3_reg <= gate2_reg;
      rise3_reg <= rise2_reg;
    end
  end

  // Settings for the output stage
  reg [SHIFT_W-1:0] dc_shift_reg;
  reg [THR_W-1:0] ta_thr_reg;
  reg [EXT_W-1:0] ta_ext_reg;
  wire [SHIFT_W-1:0] dc_shift_used = rise3_reg ? cfg_dc_shift : dc_shift_reg;
  wire [THR_W-1:0] ta_thr_used = rise3_reg ? cfg_ta_thr : ta_thr_reg;
  wire [EXT_W-1:0] ta_ext_used = rise3_reg ? cfg_ta_ext : ta_ext_reg;

  // Detect thermal asperity
  wire signed [SUM_W-1:0] ta_limit = $signed({1'b0, ta_thr_used, 3'b000});
  wire ta_hit = (ta_thr_used != {THR_W{1'b0}}) && ((sum3_reg > ta_limit) || (sum3_reg < -ta_limit));
  reg [EXT_W-1:0] ta_count_reg;
  reg [EXT_W-1:0] ta_count_next;
  wire [LANES-1:0] flag_next;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_flag
      localparam [EXT_W-1:0] LANE = g;
      assign flag_next[g] = ta_hit || (ta_count_reg > LANE);
    end
  endgenerate

  always @(*) begin
    if (ta_hit) begin
      ta_count_next = ta_ext_used;
    end else if (ta_count_reg > LANES[EXT_W-1:0]) begin
      ta_count_next = ta_count_reg - LANES[EXT_W-1:0];
    end else begin
      ta_count_next = {EXT_W{1'b0}};
    end
  end

  // Update the DC estimate from both loops
  wire signed [DC_W-1:0] dc_scaled = {
    {(DC_W - SUM_W - DC_STEP_SHIFT) {sum3_reg[SUM_W-1]}}, sum3_reg, {DC_STEP_SHIFT{1'b0}}
  };
  wire signed [DC_W-1:0] dc_step = dc_scaled >>> dc_shift_used;
  wire mean_hold = (dc_shift_used == {SHIFT_W{1'b0}}) || (|flag_next);
  wire signed [DC_W-1:0] mean_step = mean_hold ? {DC_W{1'b0}} : dc_step;
  wire signed [DC_W+1:0] dc_sum = {{2{dc_reg[DC_W-1]}}, dc_reg} +
      {{2{mean_step[DC_W-1]}}, mean_step} + {{2{base_step_reg[DC_W-1]}}, base_step_reg};
  reg signed [DC_W-1:0] dc_next;

  always @(*) begin
    if (dc_sum > DC_MAX) begin
      dc_next = DC_MAX[DC_W-1:0];
    end else if (dc_sum < DC_MIN) begin
      dc_next = DC_MIN[DC_W-1:0];
    end else begin
      dc_next = dc_sum[DC_W-1:0];
    end
  end

  // Correct asymmetry
  wire [SMP_W*LANES-1:0] out_next;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_mra
      wire signed [SMP_W-1:0] sample = b3_reg[g*SMP_W+:SMP_W];
      wire signed [SMP_W-1:0] correction = corr3_reg[g*SMP_W+:SMP_W];
      wire signed [SUM_W-1:0] corrected = {{2{sample[SMP_W-1]}}, sample} - {{2{correction[SMP_W-1]}}, correction};
      assign out_next[g*SMP_W+:SMP_W] = sat8(corrected);
    end
  endgenerate

  // Output register
  reg [SMP_W*LANES-1:0] out_reg;
  reg [      LANES-1:0] erase_reg;
  reg                   gate_out_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dc_reg       <= {DC_W{1'b0}};
      ta_count_reg <= {EXT_W{1'b0}};
      dc_shift_reg <= {SHIFT_W{1'b0}};
      ta_thr_reg   <= {THR_W{1'b0}};
      ta_ext_reg   <= {EXT_W{1'b0}};
      out_reg      <= {SMP_W * LANES{1'b0}};
      erase_reg    <= {LANES{1'b0}};
      gate_out_reg <= 1'b0;
    end else begin
      dc_reg       <= dc_next;
      ta_count_reg <= ta_count_next;
      dc_shift_reg <= dc_shift_used;
      ta_thr_reg   <= ta_thr_used;
      ta_ext_reg   <= ta_ext_used;
      out_reg      <= out_next;
      erase_reg    <= flag_next;
      gate_out_reg <= gate3_reg;
    end
  end

  assign cnd_data  = out_reg;
  assign cnd_erase = erase_reg;
  assign cnd_gate  = gate_out_reg;

  function automatic [SMP_W-1:0] sat8;
    input signed [SUM_W-1:0] value;
    begin
      if (value > 10'sd127) begin
        sat8 = 8'h7f;
      end else if (value < -10'sd128) begin
        sat8 = 8'h80;
      end else begin
        sat8 = value[SMP_W-1:0];
      end
    end
  endfunction

  function automatic signed [SUM_W-1:0] sext8;
    input [SMP_W-1:0] value;
    begin
      sext8 = {{(SUM_W - SMP_W) {value[SMP_W-1]}}, value};
    end
  endfunction

  function automatic [SQ_W-1:0] square8;
    input [SMP_W-1:0] value;
    reg signed [SMP_W:0] wide;
    begin
      wide = {value[SMP_W-1], value};
      square8 = wide * wide;
    end
  endfunction

endmodule
