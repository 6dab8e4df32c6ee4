// One-read one-write RAM wrapper
module wp_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter integer COPIES = 1
) (
    input  wire                     clk,
    input  wire [        WIDTH-1:0] wdata,
    /* verilator lint_off UNUSEDSIGNAL */
    // The simulation model reads only the first control copy
    input  wire [       COPIES-1:0] wen,
    input  wire [COPIES*ADDR_W-1:0] waddr,
    input  wire [       COPIES-1:0] ren,
    input  wire [COPIES*ADDR_W-1:0] raddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [        WIDTH-1:0] rdata
);

`ifdef WP_ASAP7_MACROS
  localparam integer USE_MACRO = (DEPTH * WIDTH > 4096) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO != 0) begin : g_macro
      localparam integer MDEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
      localparam integer MWIDTH = (MDEPTH == 32) ? 46 : 64;
      localparam integer MADDR_W = $clog2(MDEPTH);
      localparam integer ROWS = (DEPTH + MDEPTH - 1) / MDEPTH;
      localparam integer COLS = (WIDTH + MWIDTH - 1) / MWIDTH;
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer GROUP = (COLS + COPIES - 1) / COPIES;

      wire [ROWS*COLS*MWIDTH-1:0] macro_rdata;
      wire [     COLS*MWIDTH-1:0] wdata_pad;
      wire [  COPIES*MADDR_W-1:0] macro_waddr;
      wire [  COPIES*MADDR_W-1:0] macro_raddr;
      wire [    COPIES*ROW_W-1:0] wrow;
      wire [    COPIES*ROW_W-1:0] rrow;
      reg  [           ROW_W-1:0] rrow_reg;
      wire [     COLS*MWIDTH-1:0] row_rdata;

      assign wdata_pad = {{(COLS * MWIDTH - WIDTH) {1'b0}}, wdata};

      // Split each control copy into macro address and row
      genvar k;
      for (k = 0; k < COPIES; k = k + 1) begin : g_copy
        if (ROWS > 1) begin : g_rows
          assign macro_waddr[k*MADDR_W+:MADDR_W] = waddr[k*ADDR_W+:MADDR_W];
          assign macro_raddr[k*MADDR_W+:MADDR_W] = raddr[k*ADDR_W+:MADDR_W];
          assign wrow[k*ROW_W+:ROW_W]            = waddr[k*ADDR_W+MADDR_W+:ROW_W];
          assign rrow[k*ROW_W+:ROW_W]            = raddr[k*ADDR_W+MADDR_W+:ROW_W];
        end else begin : g_one_row
          assign macro_waddr[k*MADDR_W+:MADDR_W] = {
            {(MADDR_W - ADDR_W) {1'b0}}, waddr[k*ADDR_W+:ADDR_W]
          };
          assign macro_raddr[k*MADDR_W+:MADDR_W] = {
            {(MADDR_W - ADDR_W) {1'b0}}, raddr[k*ADDR_W+:ADDR_W]
          };
          assign wrow[k*ROW_W+:ROW_W] = {ROW_W{1'b0}};
          assign rrow[k*ROW_W+:ROW_W] = {ROW_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (ren[0]) rrow_reg <= rrow[ROW_W-1:0];
      end

      // Column c takes control copy c / GROUP, so one copy drives GROUP columns
      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          localparam integer COPY = c / GROUP;
          wire row_wen = wen[COPY] && (wrow[COPY*ROW_W+:ROW_W] == r[ROW_W-1:0]);
          wire row_ren = ren[COPY] && (rrow[COPY*ROW_W+:ROW_W] == r[ROW_W-1:0]);
          if (MDEPTH == 32) begin : g_32x46
            fakeregfile_32x46 u_rf (
                .wclk     (clk),
                .wen_in   (row_wen),
                .waddr_in (macro_waddr[COPY*MADDR_W+:MADDR_W]),
                .wdata_in (wdata_pad[c*MWIDTH+:MWIDTH]),
                .wmask_in ({MWIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_ren),
                .raddr_in (macro_raddr[COPY*MADDR_W+:MADDR_W]),
                .rdata_out(macro_rdata[(r*COLS+c)*MWIDTH+:MWIDTH])
            );
          end else if (MDEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_rf (
                .wclk     (clk),
                .wen_in   (row_wen),
                .waddr_in (macro_waddr[COPY*MADDR_W+:MADDR_W]),
                .wdata_in (wdata_pad[c*MWIDTH+:MWIDTH]),
                .wmask_in ({MWIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_ren),
                .raddr_in (macro_raddr[COPY*MADDR_W+:MADDR_W]),
                .rdata_out(macro_rdata[(r*COLS+c)*MWIDTH+:MWIDTH])
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_rf (
                .wclk     (clk),
                .wen_in   (row_wen),
                .waddr_in (macro_waddr[COPY*MADDR_W+:MADDR_W]),
                .wdata_in (wdata_pad[c*MWIDTH+:MWIDTH]),
                .wmask_in ({MWIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_ren),
                .raddr_in (macro_raddr[COPY*MADDR_W+:MADDR_W]),
                .rdata_out(macro_rdata[(r*COLS+c)*MWIDTH+:MWIDTH])
            );
          end
        end
      end

      assign row_rdata = macro_rdata[rrow_reg*COLS*MWIDTH+:COLS*MWIDTH];
      assign rdata     = row_rdata[WIDTH-1:0];
    end else begin : g_model
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // Read returns the old word when both ports hit one address. The
      // copies carry equal values, so the model takes the first.
      always @(posedge clk) begin
        if (ren[0]) rdata_reg <= mem[raddr[ADDR_W-1:0]];
        if (wen[0]) mem[waddr[ADDR_W-1:0]] <= wdata;
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
