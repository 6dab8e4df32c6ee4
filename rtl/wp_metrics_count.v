// Saturating event counter with snapshot
module wp_metrics_count #(
    parameter integer INC_W   = 1,
    parameter integer COUNT_W = 32
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               snap,
    input  wire [  INC_W-1:0] inc,
    output wire [COUNT_W-1:0] snapshot
);

  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  reg  [COUNT_W-1:0] live_reg;
  reg  [COUNT_W-1:0] snapshot_reg;
  wire [COUNT_W-1:0] base = snap ? {COUNT_W{1'b0}} : live_reg;
  wire [  COUNT_W:0] sum = {1'b0, base} + {{(COUNT_W + 1 - INC_W) {1'b0}}, inc};

  // Start a new interval with this cycle's events on a snapshot
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg     <= {COUNT_W{1'b0}};
      snapshot_reg <= {COUNT_W{1'b0}};
    end else begin
      live_reg <= sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
      if (snap) snapshot_reg <= live_reg;
    end
  end

  assign snapshot = snapshot_reg;

endmodule
