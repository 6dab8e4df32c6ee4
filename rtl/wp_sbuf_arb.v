// Sector buffer bank arbiter
module wp_sbuf_arb #(
    parameter integer REQ_W      = 3,
    parameter integer REQUESTERS = 1 << REQ_W,
    parameter integer BANKS      = 16,
    parameter integer BANK_W     = 4
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [       REQUESTERS-1:0] req_valid,
    input  wire [REQUESTERS*BANK_W-1:0] req_bank,
    input  wire [            BANKS-1:0] bank_taken,
    output reg  [       REQUESTERS-1:0] grant,
    output reg  [            BANKS-1:0] bank_go,
    output reg  [      BANKS*REQ_W-1:0] bank_sel
);

  reg     [REQ_W-1:0] priority_reg;
  reg     [REQ_W-1:0] candidate;
  reg                 found;
  integer             b;
  integer             i;

  // Rotate the first requester every cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      priority_reg <= {REQ_W{1'b0}};
    end else begin
      priority_reg <= priority_reg + 1'b1;
    end
  end

  // Pick one requester per free bank
  always @(*) begin
    grant    = {REQUESTERS{1'b0}};
    bank_go  = {BANKS{1'b0}};
    bank_sel = {BANKS * REQ_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      found = 1'b0;
      for (i = 0; i < REQUESTERS; i = i + 1) begin
        candidate = priority_reg + i[REQ_W-1:0];
        if (!found && !bank_taken[b] && req_valid[candidate] &&
            req_bank[candidate*BANK_W+:BANK_W] == b[BANK_W-1:0]) begin
          found = 1'b1;
          grant[candidate] = 1'b1;
          bank_go[b] = 1'b1;
          bank_sel[b*REQ_W+:REQ_W] = candidate;
        end
      end
    end
  end

endmodule
