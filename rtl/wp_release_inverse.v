// Inverse codebook
`include "wp_defs.vh"

module wp_release_inverse (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     tbl_wr_valid,
    input  wire [   `WP_TSEL_W-1:0] tbl_wr_sel,
    input  wire                     tbl_wr_bank,
    input  wire [  `WP_TADDR_W-1:0] tbl_wr_addr,
    input  wire [             31:0] tbl_wr_data,
    input  wire                     tbl_open,
    input  wire [   `WP_TSEL_W-1:0] tbl_open_sel,
    input  wire                     tbl_open_bank,
    output wire                     tbl_dup_err,
    input  wire                     lookup_ren,
    input  wire                     lookup_take,
    input  wire                     lookup_bank,
    input  wire [  `WP_CB_CW_W-1:0] lookup_code,
    output wire                     lookup_flag,
    output wire [`WP_CB_DATA_W-1:0] lookup_data
);

  localparam integer CW_MAX = `WP_CB_CW_W;
  localparam integer DATA_MAX = `WP_CB_DATA_W;
  localparam integer INV_INDEX_W = `WP_CB_CW_W + 1;
  localparam integer INV_FLAGS = 2 * `WP_INV_ENTRIES;

  // A codebook write carries a 10-bit codeword and an 8-bit entry index
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           31:0] unused_table_data = tbl_wr_data;
  wire [`WP_TADDR_W-1:0] unused_table_addr = tbl_wr_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Valid flag per entry
  reg  [  INV_FLAGS-1:0] inv_valid_reg;
  wire                   cb_write = tbl_wr_valid && tbl_wr_sel == `WP_TSEL_CODEBOOK;
  wire [INV_INDEX_W-1:0] cb_index = {tbl_wr_bank, tbl_wr_data[CW_MAX-1:0]};
  wire                   cb_clear = tbl_open && tbl_open_sel == `WP_TSEL_CODEBOOK;
  wire [INV_INDEX_W-1:0] lookup_index = {lookup_bank, lookup_code};

  // Flags are table state, so reset keeps them and OPEN clears them
  always @(posedge clk) begin
    if (cb_clear) begin
      inv_valid_reg[tbl_open_bank*`WP_INV_ENTRIES+:`WP_INV_ENTRIES] <= {`WP_INV_ENTRIES{1'b0}};
    end else if (cb_write) begin
      inv_valid_reg[cb_index] <= 1'b1;
    end
  end

  // Report a duplicate codeword in the cycle after its write
  reg dup_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dup_reg <= 1'b0;
    end else begin
      dup_reg <= cb_write && inv_valid_reg[cb_index];
    end
  end

  assign tbl_dup_err = dup_reg;

  // Entry index by codeword
  wp_ram_1r1w #(
      .DEPTH(INV_FLAGS),
      .WIDTH(DATA_MAX)
  ) u_inverse (
      .clk  (clk),
      .wen  (cb_write),
      .waddr(cb_index),
      .wdata(tbl_wr_addr[DATA_MAX-1:0]),
      .ren  (lookup_ren),
      .raddr(lookup_index),
      .rdata(lookup_data)
  );

  // Flag of the codeword looked up
  reg flag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flag_reg <= 1'b0;
    end else if (lookup_take) begin
      flag_reg <= inv_valid_reg[lookup_index];
    end
  end

  assign lookup_flag = flag_reg;

endmodule
