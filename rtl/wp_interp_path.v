// Interpolator NCO and FIR path
`include "wp_defs.vh"

module wp_interp_path #(
    parameter signed [17:0] TERM_START = -18'sd167
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire        [`WP_BEAT_W-1:0] s_data,
    input  wire        [ `WP_LANES-1:0] s_erase,
    input  wire                         s_gate,
    input  wire                         s_start,
    input  wire                         band,
    input  wire        [          22:0] step,
    input  wire                         jump_valid,
    input  wire        [          22:0] jump,
    output wire                         m_valid,
    output wire        [`WP_BEAT_W-1:0] m_data,
    output wire        [ `WP_LANES-1:0] m_erase,
    output wire                         m_gate,
    output wire        [          15:0] bit_count,
    output wire signed [          17:0] bit_term
);

  localparam LANES = `WP_LANES;
  localparam SMP_W = `WP_SMP_W;
  localparam BEAT_W = `WP_BEAT_W;
  localparam NCO_W = `WP_NCO_W;
  localparam S_W = 23;
  localparam T_W = 26;
  localparam COUNT_W = 16;
  localparam TERM_W = 18;
  localparam JUMP_W = 23;
  localparam WINDOW = 12;
  localparam FIR_DELAY = 5;
  localparam [T_W-1:0] SPAN = 26'd8388608;

  // Stage the beat for the NCO
  reg gate1_reg;
  reg start1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gate1_reg  <= 1'b0;
      start1_reg <= 1'b0;
    end else begin
      gate1_reg  <= s_gate;
      start1_reg <= s_start;
    end
  end

  // Place the instants of the beat
  reg        [  NCO_W-1:0] pos_reg;
  reg        [COUNT_W-1:0] count_reg;
  reg signed [ TERM_W-1:0] term_reg;

  wire       [  NCO_W-1:0] pos = start1_reg ? {NCO_W{1'b0}} : pos_reg;
  wire       [    T_W-1:0] step_wide = {{(T_W - S_W) {1'b0}}, step};
  wire       [    T_W-1:0] jump_wide = jump_valid ? {{(T_W - JUMP_W) {1'b0}}, jump} : {T_W{1'b0}};
  wire       [    T_W-1:0] t0 = {{(T_W - NCO_W) {1'b0}}, pos};
  wire       [    T_W-1:0] t1 = t0 + step_wide;
  wire       [    T_W-1:0] t2 = t0 + {step_wide[T_W-2:0], 1'b0};
  wire       [    T_W-1:0] t3 = t1 + {step_wide[T_W-2:0], 1'b0};
  wire       [  LANES-1:0] below = {t3 < SPAN, t2 < SPAN, t1 < SPAN, t0 < SPAN};

  // Advance the NCO past the beat
  wire       [    T_W-1:0] next0 = t0 + jump_wide - SPAN;
  wire       [    T_W-1:0] next1 = t1 + jump_wide - SPAN;
  wire       [    T_W-1:0] next2 = t2 + jump_wide - SPAN;
  wire       [    T_W-1:0] next3 = t3 + jump_wide - SPAN;
  wire       [    T_W-1:0] next4 = t0 + {step_wide[T_W-3:0], 2'b00} + jump_wide - SPAN;
  // The position after a beat stays below twice the largest step.
  /* verilator lint_off UNUSEDSIGNAL */
  reg        [    T_W-1:0] pos_next;
  /* verilator lint_on UNUSEDSIGNAL */
  reg        [        2:0] lanes_used;

  always @(*) begin
    casez (below)
      4'b1???: begin
        pos_next   = next4;
        lanes_used = 3'd4;
      end
      4'b01??: begin
        pos_next   = next3;
        lanes_used = 3'd3;
      end
      4'b001?: begin
        pos_next   = next2;
        lanes_used = 3'd2;
      end
      4'b0001: begin
        pos_next   = next1;
        lanes_used = 3'd1;
      end
      default: begin
        pos_next   = next0;
        lanes_used = 3'd0;
      end
    endcase
  end

  wire [COUNT_W-1:0] count = start1_reg ? {COUNT_W{1'b0}} : count_reg;
  wire signed [TERM_W-1:0] term = start1_reg ? TERM_START : term_reg;

  // Lane instants
  reg [LANES-1:0] lane_valid_reg;
  reg [2*LANES-1:0] lane_offset_reg;
  reg [6*LANES-1:0] lane_phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pos_reg        <= {NCO_W{1'b0}};
      count_reg      <= {COUNT_W{1'b0}};
      term_reg       <= TERM_START;
      lane_valid_reg <= {LANES{1'b0}};
    end else begin
      if (gate1_reg) begin
        pos_reg   <= pos_next[NCO_W-1:0];
        count_reg <= count + {{(COUNT_W - 3) {1'b0}}, lanes_used};
        term_reg  <= term + $signed({{(TERM_W - 4) {1'b0}}, lanes_used, 1'b0});
      end
      lane_valid_reg <= below & {LANES{gate1_reg}};
    end
  end

  always @(posedge clk) begin
    lane_offset_reg <= {t3[22:21], t2[22:21], t1[22:21], t0[22:21]};
    lane_phase_reg  <= {t3[20:15], t2[20:15], t1[20:15], t0[20:15]};
  end

  // Keep three beats of samples
  reg [BEAT_W-1:0] beat0_reg;
  reg [BEAT_W-1:0] beat1_reg;
  reg [BEAT_W-1:0] beat2_reg;
  reg [ LANES-1:0] erase0_reg;
  reg [ LANES-1:0] erase1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat0_reg  <= {BEAT_W{1'b0}};
      beat1_reg  <= {BEAT_W{1'b0}};
      beat2_reg  <= {BEAT_W{1'b0}};
      erase0_reg <= {LANES{1'b0}};
      erase1_reg <= {LANES{1'b0}};
    end else begin
      beat0_reg  <= s_data;
      beat1_reg  <= beat0_reg;
      beat2_reg  <= beat1_reg;
      erase0_reg <= s_erase;
      erase1_reg <= erase0_reg;
    end
  end

  wire [SMP_W*WINDOW-1:0] window = {beat0_reg, beat1_reg, beat2_reg};
  wire [4:0] lane_erase = {erase0_reg[0], erase1_reg};

  // Interpolate each lane
  wire [LANES-1:0] fir_valid;
  wire [BEAT_W-1:0] fir_data;
  wire [LANES-1:0] fir_erase;

  genvar g;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      wp_interp_lane u_lane (
          .clk     (clk),
          .rst_n   (rst_n),
          .band    (band),
          .s_valid (lane_valid_reg[g]),
          .s_offset(lane_offset_reg[2*g+:2]),
          .s_phase (lane_phase_reg[6*g+:6]),
          .s_window(window),
          .s_erase (lane_erase),
          .m_valid (fir_valid[g]),
          .m_data  (fir_data[SMP_W*g+:SMP_W]),
          .m_erase (fir_erase[g])
      );
    end
  endgenerate

  // Delay the gate and the start marker with the lanes
  reg [FIR_DELAY:0] gate_delay_reg;
  reg [FIR_DELAY:0] start_delay_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gate_delay_reg  <= {(FIR_DELAY + 1) {1'b0}};
      start_delay_reg <= {(FIR_DELAY + 1) {1'b0}};
    end else begin
      gate_delay_reg  <= {gate_delay_reg[FIR_DELAY-1:0], gate1_reg};
      start_delay_reg <= {start_delay_reg[FIR_DELAY-1:0], start1_reg};
    end
  end

  // Pack the samples into beats
  wp_interp_pack u_pack (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fir_valid),
      .s_data (fir_data),
      .s_erase(fir_erase),
      .s_start(start_delay_reg[FIR_DELAY]),
      .s_gate (gate_delay_reg[FIR_DELAY]),
      .m_valid(m_valid),
      .m_data (m_data),
      .m_erase(m_erase),
      .m_gate (m_gate)
  );

  assign bit_count = count_reg;
  assign bit_term  = term_reg;

endmodule
