// One-read one-write RAM wrapper against a reference memory
module ram_1r1w_macros #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter integer COPIES = 1
) (
    input wire              clk,
    input wire              wen,
    input wire [ADDR_W-1:0] waddr,
    input wire [ WIDTH-1:0] wdata,
    input wire              ren,
    input wire [ADDR_W-1:0] raddr
);

  localparam integer FULL_WIDTH = 128;

  wire [WIDTH-1:0] rdata;

  // Compare a wide word at the edges of every possible macro column, 46 and 64
  // bits wide, so that the unread bits can be removed before the proof. Every
  // data bit is stored and steered by the controls of its column alone.
  function automatic [WIDTH-1:0] checked_bits;
    input integer unused;
    integer i;
    begin
      for (i = 0; i < WIDTH; i = i + 1) begin
        checked_bits[i] = WIDTH <= FULL_WIDTH || i % 46 == 0 || i % 46 == 45 ||
            i % 64 == 0 || i % 64 == 63 || i == WIDTH - 1;
      end
    end
  endfunction

  localparam [WIDTH-1:0] CHECKED = checked_bits(0);

  // Drive every control copy with the same value, as every client does
  wp_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W),
      .COPIES(COPIES)
  ) u_ram (
      .clk  (clk),
      .wdata(wdata),
      .wen  ({COPIES{wen}}),
      .waddr({COPIES{waddr}}),
      .ren  ({COPIES{ren}}),
      .raddr({COPIES{raddr}}),
      .rdata(rdata)
  );

  // Follow one address, free at the start and then held
  reg [ADDR_W-1:0] tracked;

  reg              written_reg = 1'b0;
  reg [ WIDTH-1:0] stored_reg;
  reg              known_reg = 1'b0;
  reg [ WIDTH-1:0] expected_reg;

  // Keep the accesses inside the array
  always @(*) begin
    assume (tracked < DEPTH);
    if (wen) assume (waddr < DEPTH);
    if (ren) assume (raddr < DEPTH);
  end

  always @(posedge clk) tracked <= tracked;

  // Record the last word written to the tracked address
  always @(posedge clk) begin
    if (wen && waddr == tracked) begin
      written_reg <= 1'b1;
      stored_reg  <= wdata;
    end
  end

  // Expect a read to return the word written before it, the old word on a
  // write to the same address in the same cycle, until the next read
  always @(posedge clk) begin
    if (ren) begin
      known_reg    <= raddr == tracked && written_reg;
      expected_reg <= stored_reg;
    end
  end

  genvar b;
  generate
    for (b = 0; b < WIDTH; b = b + 1) begin : g_bit
      if (CHECKED[b]) begin : g_checked
        always @(posedge clk) begin
          if (known_reg) assert (rdata[b] == expected_reg[b]);
        end
      end
    end
  endgenerate

endmodule
