// Interpolator zero-phase start
`include "wp_defs.vh"

module wp_interp_zps (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         start,
    input  wire        [          15:0] step,
    input  wire        [          29:0] target,
    input  wire signed [          17:0] bit_term,
    input  wire                         ip_valid,
    input  wire        [`WP_BEAT_W-1:0] ip_data,
    input  wire        [ `WP_LANES-1:0] ip_erase,
    input  wire                         ip_gate,
    output wire                         freq_on,
    output wire        [ `WP_NCO_W-1:0] freq,
    output wire                         jump_valid,
    output wire        [          22:0] jump,
    output wire                         done
);

  localparam SMP_W = `WP_SMP_W;
  localparam TAP_W = `WP_TAP_W;
  localparam NCO_W = `WP_NCO_W;
  localparam INDEX_W = 5;
  localparam ACC_W = 12;
  localparam REF_W = 9;
  localparam ANG_W = 16;
  localparam PH_W = 12;
  localparam FM_W = 29;
  localparam FREQ_SHIFT = 11;
  localparam P_W = 30;
  localparam P_SHIFT = 7;
  localparam JM_W = 28;
  localparam JUMP_SHIFT = 5;
  localparam [1:0] ID_REF = 2'd0;
  localparam [1:0] ID_A = 2'd1;
  localparam [1:0] ID_B = 2'd2;
  localparam [INDEX_W-1:0] A_FIRST = 5'd1;
  localparam [INDEX_W-1:0] A_LAST = 5'd8;
  localparam [INDEX_W-1:0] B_FIRST = 5'd17;
  localparam [INDEX_W-1:0] B_LAST = 5'd24;
  localparam [INDEX_W-1:0] BEAT_MAX = 5'd31;

  // Count sector beats
  reg                gate_prev_reg;
  reg  [INDEX_W-1:0] beat_count_reg;
  wire               rise = ip_gate & ~gate_prev_reg;
  wire [INDEX_W-1:0] beat_index = rise ? {INDEX_W{1'b0}} : beat_count_reg;
  wire               beat = ip_valid & ip_gate;
  wire               in_a = beat && (beat_index >= A_FIRST) && (beat_index <= A_LAST);
  wire               in_b = beat && (beat_index >= B_FIRST) && (beat_index <= B_LAST);

  always @(posedge clk) begin
    if (!rst_n) begin
      gate_prev_reg  <= 1'b0;
      beat_count_reg <= {INDEX_W{1'b0}};
    end else begin
      gate_prev_reg <= ip_gate;
      if (beat && beat_index != BEAT_MAX) begin
        beat_count_reg <= beat_index + 1'b1;
      end else begin
        beat_count_reg <= beat_index;
      end
    end
  end

  // Correlate with the preamble tone
  wire signed [SMP_W-1:0] y0 = ip_data[0+:SMP_W];
  wire signed [SMP_W-1:0] y1 = ip_data[SMP_W+:SMP_W];
  wire signed [SMP_W-1:0] y2 = ip_data[2*SMP_W+:SMP_W];
  wire signed [SMP_W-1:0] y3 = ip_data[3*SMP_W+:SMP_W];
  wire signed [ACC_W-1:0] i_term = {{(ACC_W - SMP_W) {y0[SMP_W-1]}}, y0} - {{(ACC_W - SMP_W) {y2[SMP_W-1]}}, y2};
  wire signed [ACC_W-1:0] q_term = {{(ACC_W - SMP_W) {y3[SMP_W-1]}}, y3} - {{(ACC_W - SMP_W) {y1[SMP_W-1]}}, y1};

  reg signed [ACC_W-1:0] ia_reg;
  reg signed [ACC_W-1:0] qa_reg;
  reg signed [ACC_W-1:0] ib_reg;
  reg signed [ACC_W-1:0] qb_reg;
  reg erased_reg;
  reg a_ready_reg;
  reg b_ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ia_reg      <= {ACC_W{1'b0}};
      qa_reg      <= {ACC_W{1'b0}};
      ib_reg      <= {ACC_W{1'b0}};
      qb_reg      <= {ACC_W{1'b0}};
      erased_reg  <= 1'b0;
      a_ready_reg <= 1'b0;
      b_ready_reg <= 1'b0;
    end else begin
      if (rise) begin
        ia_reg     <= {ACC_W{1'b0}};
        qa_reg     <= {ACC_W{1'b0}};
        ib_reg     <= {ACC_W{1'b0}};
        qb_reg     <= {ACC_W{1'b0}};
        erased_reg <= 1'b0;
      end else begin
        if (in_a) begin
          ia_reg <= ia_reg + i_term;
          qa_reg <= qa_reg + q_term;
        end
        if (in_b) begin
          ib_reg <= ib_reg + i_term;
          qb_reg <= qb_reg + q_term;
        end
        if ((in_a || in_b) && (|ip_erase)) begin
          erased_reg <= 1'b1;
        end
      end
      a_ready_reg <= in_a && (beat_index == A_LAST);
      b_ready_reg <= in_b && (beat_index == B_LAST);
    end
  end

  // Form the target reference at the gate edge
  wire signed [TAP_W-1:0] g0 = target[0+:TAP_W];
  wire signed [TAP_W-1:0] g1 = target[TAP_W+:TAP_W];
  wire signed [TAP_W-1:0] g2 = target[2*TAP_W+:TAP_W];
  wire signed [TAP_W-1:0] g3 = target[3*TAP_W+:TAP_W];
  wire signed [TAP_W-1:0] g4 = target[4*TAP_W+:TAP_W];
  wire signed [REF_W-1:0] ref_u = sext_tap(
      g0
  ) - sext_tap(
      g2
  ) + sext_tap(
      g4
  ) + sext_tap(
      g3
  ) - sext_tap(
      g1
  );
  wire signed [REF_W-1:0] ref_v = sext_tap(
      g3
  ) - sext_tap(
      g1
  ) - sext_tap(
      g0
  ) + sext_tap(
      g2
  ) - sext_tap(
      g4
  );

  reg signed [REF_W-1:0] ref_u_reg;
  reg signed [REF_W-1:0] ref_v_reg;
  reg ref_ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_ready_reg <= 1'b0;
    end else begin
      ref_ready_reg <= rise;
    end
    ref_u_reg <= ref_u;
    ref_v_reg <= ref_v;
  end

  // Feed the CORDIC
  reg        [      1:0] cordic_id;
  reg signed [ANG_W-1:0] cordic_x;
  reg signed [ANG_W-1:0] cordic_y;

  always @(*) begin
    if (ref_ready_reg) begin
      cordic_id = ID_REF;
      cordic_x  = {{(ANG_W - REF_W - 4) {ref_u_reg[REF_W-1]}}, ref_u_reg, 4'd0};
      cordic_y  = {{(ANG_W - REF_W - 4) {ref_v_reg[REF_W-1]}}, ref_v_reg, 4'd0};
    end else if (a_ready_reg) begin
      cordic_id = ID_A;
      cordic_x  = {{(ANG_W - ACC_W - 2) {ia_reg[ACC_W-1]}}, ia_reg, 2'd0};
      cordic_y  = {{(ANG_W - ACC_W - 2) {qa_reg[ACC_W-1]}}, qa_reg, 2'd0};
    end else begin
      cordic_id = ID_B;
      cordic_x  = {{(ANG_W - ACC_W - 2) {ib_reg[ACC_W-1]}}, ib_reg, 2'd0};
      cordic_y  = {{(ANG_W - ACC_W - 2) {qb_reg[ACC_W-1]}}, qb_reg, 2'd0};
    end
  end

  wire             angle_valid;
  wire [      1:0] angle_id;
  wire [ANG_W-1:0] angle;

  wp_interp_cordic u_cordic (
      .clk    (clk),
      .rst_n  (rst_n),
      .keep   (ip_gate),
      .s_valid((ref_ready_reg | a_ready_reg | b_ready_reg) & ip_gate),
      .s_id   (cordic_id),
      .s_x    (cordic_x),
      .s_y    (cordic_y),
      .m_valid(angle_valid),
      .m_id   (angle_id),
      .m_angle(angle)
  );

  // Compare the window phases
  reg  [ PH_W-1:0] ref_angle_reg;
  reg  [ PH_W-1:0] a_angle_reg;

  // Angles are compared modulo one bit, so only the low bits matter.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ANG_W-1:0] angle_full = angle;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ PH_W-1:0] angle_low = angle_full[PH_W-1:0];

  always @(posedge clk) begin
    if (angle_valid && angle_id == ID_REF) begin
      ref_angle_reg <= angle_low;
    end
    if (angle_valid && angle_id == ID_A) begin
      a_angle_reg <= angle_low;
    end
  end

  wire b_done = angle_valid && (angle_id == ID_B);
  wire [PH_W-1:0] phase_diff = ref_angle_reg - angle_low;
  wire [PH_W-1:0] drift_diff = a_angle_reg - angle_low;

  reg signed [PH_W-1:0] phase_reg;
  reg signed [PH_W-1:0] drift_reg;

  always @(posedge clk) begin
    if (b_done) begin
      phase_reg <= erased_reg ? {PH_W{1'b0}} : phase_diff;
    end
  end

  // Reset the drift, which keeps ip_zps_freq known before the first measurement
  always @(posedge clk) begin
    if (!rst_n) begin
      drift_reg <= {PH_W{1'b0}};
    end else if (b_done) begin
      drift_reg <= erased_reg ? {PH_W{1'b0}} : drift_diff;
    end
  end

  // Scale the drift to a step correction
  wire signed [FM_W-1:0] freq_product = drift_reg * $signed({1'b0, step});
  reg signed [NCO_W-1:0] freq_reg;
  reg freq_on_reg;

  always @(posedge clk) begin
    freq_reg <= {
      {(NCO_W - FM_W + FREQ_SHIFT) {freq_product[FM_W-1]}}, freq_product[FM_W-1:FREQ_SHIFT]
    };
  end

  // Extrapolate the phase to the corrected beat
  // The product keeps the bits of one turn above the 2^-7 floor.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [P_W-1:0] phase_product = drift_reg * bit_term;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PH_W-1:0] phase_shift_reg;

  always @(posedge clk) begin
    phase_shift_reg <= phase_product[P_SHIFT+:PH_W];
  end

  wire [PH_W-1:0] jump_phase = phase_reg + phase_shift_reg;
  reg  [PH_W-1:0] jump_phase_reg;

  always @(posedge clk) begin
    jump_phase_reg <= jump_phase;
  end

  // Convert the jump to ADC samples
  // The jump is floored to the NCO resolution.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [JM_W-1:0] jump_product = jump_phase_reg * step;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [    22:0] jump_reg;

  always @(posedge clk) begin
    jump_reg <= jump_product[JUMP_SHIFT+:23];
  end

  // Step sequence
  reg [6:0] seq_reg;
  reg       done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_reg     <= 7'd0;
      freq_on_reg <= 1'b0;
      done_reg    <= 1'b0;
    end else begin
      seq_reg  <= {seq_reg[5:0], b_done} & {7{ip_gate}};
      done_reg <= seq_reg[6] & ip_gate;
      if (start) begin
        freq_on_reg <= 1'b0;
      end else if (seq_reg[0] && ip_gate) begin
        freq_on_reg <= 1'b1;
      end
    end
  end

  assign freq_on    = freq_on_reg;
  assign freq       = freq_reg;
  assign jump_valid = seq_reg[5];
  assign jump       = jump_reg;
  assign done       = done_reg;

  function automatic signed [REF_W-1:0] sext_tap;
    input [TAP_W-1:0] value;
    begin
      sext_tap = {{(REF_W - TAP_W) {value[TAP_W-1]}}, value};
    end
  endfunction

endmodule
