// Vectoring CORDIC for the zero-phase start
module wp_interp_cordic (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        keep,
    input  wire        s_valid,
    input  wire [ 1:0] s_id,
    input  wire [15:0] s_x,
    input  wire [15:0] s_y,
    output wire        m_valid,
    output wire [ 1:0] m_id,
    output wire [15:0] m_angle
);

  localparam W = 16;
  localparam ID_W = 2;
  localparam STAGES = 8;
  localparam signed [W-1:0] QUARTER = 16'sd4096;

  // Angles of atan(2^-i) in bits times 2^12
  function automatic signed [W-1:0] step_angle;
    input integer i;
    begin
      case (i)
        0: step_angle = 16'sd2048;
        1: step_angle = 16'sd1209;
        2: step_angle = 16'sd639;
        3: step_angle = 16'sd324;
        4: step_angle = 16'sd163;
        5: step_angle = 16'sd81;
        6: step_angle = 16'sd41;
        default: step_angle = 16'sd20;
      endcase
    end
  endfunction

  // Fold into the right half-plane
  wire signed [W-1:0] x_in = s_x;
  wire signed [W-1:0] y_in = s_y;
  reg signed [W-1:0] x_reg[0:STAGES-1];
  reg signed [W-1:0] y_reg[0:STAGES-1];
  reg signed [W-1:0] z_reg[0:STAGES-1];
  reg [ID_W-1:0] id_reg[0:STAGES-1];
  reg [STAGES-1:0] valid_reg;

  always @(posedge clk) begin
    if (!x_in[W-1]) begin
      x_reg[0] <= x_in;
      y_reg[0] <= y_in;
      z_reg[0] <= {W{1'b0}};
    end else if (!y_in[W-1]) begin
      x_reg[0] <= y_in;
      y_reg[0] <= -x_in;
      z_reg[0] <= QUARTER;
    end else begin
      x_reg[0] <= -y_in;
      y_reg[0] <= x_in;
      z_reg[0] <= -QUARTER;
    end
    id_reg[0] <= s_id;
  end

  // Rotate toward the x axis
  genvar i;

  generate
    for (i = 0; i < STAGES - 1; i = i + 1) begin : g_stage
      wire signed [W-1:0] x_shift = x_reg[i] >>> i;
      wire signed [W-1:0] y_shift = y_reg[i] >>> i;
      wire                positive = ~y_reg[i][W-1];

      always @(posedge clk) begin
        if (positive) begin
          x_reg[i+1] <= x_reg[i] + y_shift;
          y_reg[i+1] <= y_reg[i] - x_shift;
          z_reg[i+1] <= z_reg[i] + step_angle(i);
        end else begin
          x_reg[i+1] <= x_reg[i] - y_shift;
          y_reg[i+1] <= y_reg[i] + x_shift;
          z_reg[i+1] <= z_reg[i] - step_angle(i);
        end
        id_reg[i+1] <= id_reg[i];
      end
    end
  endgenerate

  // Finish the last rotation on the angle alone
  // The last step only moves z, so it is left unregistered to keep the
  // angle inside the cycle budget of the zero-phase start.
  wire signed [W-1:0] z_last = y_reg[STAGES-1][W-1] ? z_reg[STAGES-1] - step_angle(STAGES - 1) :
      z_reg[STAGES-1] + step_angle(STAGES - 1);

  // Valid chain, dropped when the gate falls
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], s_valid} & {STAGES{keep}};
    end
  end

  assign m_valid = valid_reg[STAGES-1];
  assign m_id    = id_reg[STAGES-1];
  assign m_angle = z_last;

endmodule
