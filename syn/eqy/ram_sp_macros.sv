// Single-port RAM wrapper against a reference memory
module ram_sp_macros #(
    parameter integer DEPTH = 288,
    parameter integer WIDTH = 288
) (
    input wire                     clk,
    input wire                     en,
    input wire                     we,
    input wire [$clog2(DEPTH)-1:0] addr,
    input wire [        WIDTH-1:0] wdata
);

  localparam integer ADDR_W = $clog2(DEPTH);

  wire [WIDTH-1:0] rdata;

  wp_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // Follow one address, free at the start and then held
  reg [ADDR_W-1:0] tracked;

  reg             written_reg = 1'b0;
  reg [WIDTH-1:0] stored_reg;
  reg             known_reg = 1'b0;
  reg [WIDTH-1:0] expected_reg;

  // Keep the accesses inside the array, as every user of the wrapper does
  always @(*) begin
    assume (tracked < DEPTH);
    if (en) assume (addr < DEPTH);
  end

  always @(posedge clk) tracked <= tracked;

  // Record the last word written to the tracked address
  always @(posedge clk) begin
    if (en && we && addr == tracked) begin
      written_reg <= 1'b1;
      stored_reg  <= wdata;
    end
  end

  // Expect a read of it to return that word until the next read of any address
  always @(posedge clk) begin
    if (en && !we) begin
      known_reg    <= addr == tracked && written_reg;
      expected_reg <= stored_reg;
    end
  end

  always @(posedge clk) begin
    if (known_reg) assert (rdata == expected_reg);
  end

endmodule
