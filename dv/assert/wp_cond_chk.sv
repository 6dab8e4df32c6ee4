// Conditioning checker
module wp_cond_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       rgate,
    input wire [3:0] cnd_erase,
    input wire       cnd_gate
);

  localparam LATENCY = 5;

  // Count cycles since reset
  reg [2:0] age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      age_reg <= 3'd0;
    end else if (age_reg != LATENCY[2:0]) begin
      age_reg <= age_reg + 3'd1;
    end
  end

  // Gate latency
  property p_gate_latency;
    @(posedge clk) disable iff (!rst_n) age_reg == LATENCY[2:0] |-> cnd_gate == $past(
        rgate, LATENCY
    );
  endproperty
  a_gate_latency :
  assert property (p_gate_latency)
  else $error("wp_cond_chk: cnd_gate is not rgate delayed by %0d cycles", LATENCY);

  // Known outputs
  property p_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {cnd_gate, cnd_erase}
    );
  endproperty
  a_known :
  assert property (p_known)
  else $error("wp_cond_chk: unknown gate or erase flag");

endmodule

bind wp_cond wp_cond_chk u_wp_cond_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .rgate    (rgate),
    .cnd_erase(cnd_erase),
    .cnd_gate (cnd_gate)
);
