// Bank arbiter slice timing harness
module wp_sbuf_arb_slice #(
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
    output wire [       REQUESTERS-1:0] grant,
    output wire [            BANKS-1:0] bank_go,
    output wire [      BANKS*REQ_W-1:0] bank_sel
);

  reg [       REQUESTERS-1:0] req_valid_reg;
  reg [REQUESTERS*BANK_W-1:0] req_bank_reg;
  reg [            BANKS-1:0] bank_taken_reg;

  // Register the requests and bank uses, as the sector buffer does
  // The sector buffer takes the requests from flops and the bank uses from a
  // few gates after flops, so every arbiter input starts at a flop here, and
  // the outputs keep the port budget for the enables and address muxes that
  // follow the arbiter in the unit.
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg  <= {REQUESTERS{1'b0}};
      req_bank_reg   <= {REQUESTERS * BANK_W{1'b0}};
      bank_taken_reg <= {BANKS{1'b0}};
    end else begin
      req_valid_reg  <= req_valid;
      req_bank_reg   <= req_bank;
      bank_taken_reg <= bank_taken;
    end
  end

  wp_sbuf_arb #(
      .REQ_W     (REQ_W),
      .REQUESTERS(REQUESTERS),
      .BANKS     (BANKS),
      .BANK_W    (BANK_W)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid_reg),
      .req_bank  (req_bank_reg),
      .bank_taken(bank_taken_reg),
      .grant     (grant),
      .bank_go   (bank_go),
      .bank_sel  (bank_sel)
  );

endmodule
