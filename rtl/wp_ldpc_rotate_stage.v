// LDPC rotation stage
module wp_ldpc_rotate_stage #(
    parameter integer LANES       = 384,
    parameter integer LANE_W      = 9,
    parameter integer FIRST_LEVEL = 0,
    parameter integer INVERSE     = 0
) (
    input  wire [             2:0] amount,
    input  wire [LANES*LANE_W-1:0] s_data,
    output reg  [LANES*LANE_W-1:0] m_data
);

  localparam integer LEVELS = 3;

  reg     [LANES*LANE_W-1:0] rotated;
  integer                    level;
  integer                    lane;
  integer                    step;
  integer                    source;

  // Rotate by 2^level lanes where the amount bit is set
  always @* begin
    m_data  = s_data;
    rotated = s_data;
    for (level = 0; level < LEVELS; level = level + 1) begin
      step = (1 << (FIRST_LEVEL + level));
      if (step >= LANES) step = step - LANES;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        source = (INVERSE != 0) ? lane + LANES - step : lane + step;
        if (source >= LANES) source = source - LANES;
        rotated[lane*LANE_W+:LANE_W] = m_data[source*LANE_W+:LANE_W];
      end
      if (amount[level]) m_data = rotated;
    end
  end

endmodule
