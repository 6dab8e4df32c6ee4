// LDPC circulant rotator
module wp_ldpc_rotate #(
    parameter integer LANES   = 384,
    parameter integer LANE_W  = 9,
    parameter integer SHIFT_W = 9,
    parameter integer INVERSE = 0
) (
    input  wire                    clk,
    input  wire [     SHIFT_W-1:0] s_shift,
    input  wire [LANES*LANE_W-1:0] s_data,
    output wire [LANES*LANE_W-1:0] m_data
);

  localparam integer WORD_W = LANES * LANE_W;

  wire [ WORD_W-1:0] stage0_data;
  wire [ WORD_W-1:0] stage1_data;
  wire [ WORD_W-1:0] stage2_data;
  reg  [ WORD_W-1:0] stage1_reg;
  reg  [ WORD_W-1:0] stage2_reg;
  reg  [ WORD_W-1:0] stage3_reg;
  reg  [SHIFT_W-4:0] shift1_reg;
  reg  [        2:0] shift2_reg;

  // Levels 0 to 2
  wp_ldpc_rotate_stage #(
      .LANES      (LANES),
      .LANE_W     (LANE_W),
      .FIRST_LEVEL(0),
      .INVERSE    (INVERSE)
  ) u_stage0 (
      .amount(s_shift[2:0]),
      .s_data(s_data),
      .m_data(stage0_data)
  );

  // Levels 3 to 5
  wp_ldpc_rotate_stage #(
      .LANES      (LANES),
      .LANE_W     (LANE_W),
      .FIRST_LEVEL(3),
      .INVERSE    (INVERSE)
  ) u_stage1 (
      .amount(shift1_reg[2:0]),
      .s_data(stage1_reg),
      .m_data(stage1_data)
  );

  // Levels 6 to 8
  wp_ldpc_rotate_stage #(
      .LANES      (LANES),
      .LANE_W     (LANE_W),
      .FIRST_LEVEL(6),
      .INVERSE    (INVERSE)
  ) u_stage2 (
      .amount(shift2_reg),
      .s_data(stage2_reg),
      .m_data(stage2_data)
  );

  // Pipeline registers
  always @(posedge clk) begin
    stage1_reg <= stage0_data;
    shift1_reg <= s_shift[SHIFT_W-1:3];
    stage2_reg <= stage1_data;
    shift2_reg <= shift1_reg[5:3];
    stage3_reg <= stage2_data;
  end

  assign m_data = stage3_reg;

endmodule
