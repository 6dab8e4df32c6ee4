// Quiet-beat detector

module wp_quiet #(
    parameter integer LANES   = 4,
    parameter integer QUIET_W = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             dec_valid,
    input  wire [LANES-1:0] dec_bits,
    output wire             quiet
);

  // Keep the decisions of the three beats before
  reg  [QUIET_W-LANES-1:0] hist_reg;
  wire [      QUIET_W-1:0] window = {dec_bits, hist_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      hist_reg <= {(QUIET_W - LANES) {1'b0}};
    end else if (dec_valid) begin
      hist_reg <= window[QUIET_W-1:LANES];
    end
  end

  // Flag a window without a transition
  assign quiet = (&window) || !(|window);

endmodule
