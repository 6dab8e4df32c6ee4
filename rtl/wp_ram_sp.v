// Single-port RAM wrapper
module wp_ram_sp #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam integer SHAPES = 5;
  localparam integer MACRO_OVERHEAD = 4096;

  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        0: shape_depth = 64;
        1: shape_depth = 128;
        2: shape_depth = 256;
        3: shape_depth = 256;
        default: shape_depth = 2048;
      endcase
    end
  endfunction

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        0: shape_width = 256;
        1: shape_width = 64;
        2: shape_width = 256;
        3: shape_width = 32;
        default: shape_width = 39;
      endcase
    end
  endfunction

  function integer shape_cost;
    input integer shape;
    input integer depth;
    input integer width;
    integer rows;
    integer cols;
    begin
      rows = (depth + shape_depth(shape) - 1) / shape_depth(shape);
      cols = (width + shape_width(shape) - 1) / shape_width(shape);
      shape_cost = rows * cols * (shape_depth(shape) * shape_width(shape) + MACRO_OVERHEAD);
    end
  endfunction

  function integer best_shape;
    input integer depth;
    input integer width;
    integer shape;
    begin
      best_shape = 0;
      for (shape = 1; shape < SHAPES; shape = shape + 1) begin
        if (shape_cost(shape, depth, width) < shape_cost(best_shape, depth, width))
          best_shape = shape;
      end
    end
  endfunction

`ifdef WP_ASAP7_MACROS
  localparam integer USE_MACRO = (DEPTH * WIDTH > 4096) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO != 0) begin : g_macro
      // Pick the macro shape with the fewest bits, counting each macro's periphery
      localparam integer SHAPE = best_shape(DEPTH, WIDTH);
      localparam integer MDEPTH = shape_depth(SHAPE);
      localparam integer MWIDTH = shape_width(SHAPE);
      localparam integer MADDR_W = $clog2(MDEPTH);
      localparam integer ROWS = (DEPTH + MDEPTH - 1) / MDEPTH;
      localparam integer COLS = (WIDTH + MWIDTH - 1) / MWIDTH;
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      wire [ROWS*COLS*MWIDTH-1:0] macro_rdata;
      wire [     COLS*MWIDTH-1:0] wdata_pad;
      wire [         MADDR_W-1:0] macro_addr;
      wire [           ROW_W-1:0] row_sel;
      reg  [           ROW_W-1:0] row_sel_reg;
      wire [     COLS*MWIDTH-1:0] row_rdata;

      assign wdata_pad = {{(COLS * MWIDTH - WIDTH) {1'b0}}, wdata};

      if (ROWS > 1) begin : g_rows
        assign macro_addr = addr[MADDR_W-1:0];
        assign row_sel    = addr[ADDR_W-1:MADDR_W];
      end else begin : g_one_row
        assign macro_addr = {{(MADDR_W - ADDR_W) {1'b0}}, addr};
        assign row_sel    = {ROW_W{1'b0}};
      end

      always @(posedge clk) begin
        if (en && !we) row_sel_reg <= row_sel;
      end

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire ce = en && (row_sel == r[ROW_W-1:0]);
          if (SHAPE == 0) begin : g_64x256
            fakeram7_64x256 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MWIDTH+:MWIDTH]),
                .rd_out (macro_rdata[(r*COLS+c)*MWIDTH+:MWIDTH])
            );
          end else if (SHAPE == 1) begin : g_128x64
            fakeram7_128x64 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MWIDTH+:MWIDTH]),
                .rd_out (macro_rdata[(r*COLS+c)*MWIDTH+:MWIDTH])
            );
          end else if (SHAPE == 2) begin : g_256x256
            fakeram7_256x256 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MWIDTH+:MWIDTH]),
                .rd_out (macro_rdata[(r*COLS+c)*MWIDTH+:MWIDTH])
            );
          end else if (SHAPE == 3) begin : g_256x32
            fakeram7_256x32 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MWIDTH+:MWIDTH]),
                .rd_out (macro_rdata[(r*COLS+c)*MWIDTH+:MWIDTH])
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MWIDTH+:MWIDTH]),
                .rd_out (macro_rdata[(r*COLS+c)*MWIDTH+:MWIDTH])
            );
          end
        end
      end

      assign row_rdata = macro_rdata[row_sel_reg*COLS*MWIDTH+:COLS*MWIDTH];
      assign rdata     = row_rdata[WIDTH-1:0];
    end else begin : g_model
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) mem[addr] <= wdata;
          else rdata_reg <= mem[addr];
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
