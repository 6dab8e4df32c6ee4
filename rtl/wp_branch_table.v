// Branch-enable tables
`include "wp_defs.vh"

module wp_branch_table #(
    parameter integer PORTS = `WP_ENGINES
) (
    input  wire                          clk,
    input  wire                          tbl_wr_valid,
    input  wire [        `WP_TSEL_W-1:0] tbl_wr_sel,
    input  wire                          tbl_wr_bank,
    input  wire [       `WP_TADDR_W-1:0] tbl_wr_addr,
    input  wire [                  31:0] tbl_wr_data,
    input  wire [             PORTS-1:0] rd_enable,
    input  wire [             PORTS-1:0] rd_bank,
    input  wire [PORTS*`WP_BT_POS_W-1:0] rd_position,
    output wire [PORTS*2*`WP_STATES-1:0] rd_data
);

  localparam integer ENTRIES = 2 * `WP_BT_POS;
  localparam integer ENABLE_W = 2 * `WP_STATES;

  reg [ENABLE_W-1:0] table_reg[0:ENTRIES-1];

  // Write from the table bus
  wire write_hit = tbl_wr_valid && (tbl_wr_sel == `WP_TSEL_BRANCH) && (tbl_wr_addr < `WP_BT_POS);
  wire [`WP_BT_POS_W-1:0] write_position = tbl_wr_addr[`WP_BT_POS_W-1:0];
  wire [`WP_BT_POS_W:0] write_index = tbl_wr_bank ? ({1'b0, write_position} + `WP_BT_POS) :
      {1'b0, write_position};

  always @(posedge clk) begin
    if (write_hit) begin
      table_reg[write_index] <= tbl_wr_data[ENABLE_W-1:0];
    end
  end

  // Registered read per engine
  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      reg [ENABLE_W-1:0] data_reg;
      wire [`WP_BT_POS_W-1:0] position = rd_position[p*`WP_BT_POS_W+:`WP_BT_POS_W];
      wire [`WP_BT_POS_W:0] index = rd_bank[p] ? ({1'b0, position} + `WP_BT_POS) : {1'b0, position};

      always @(posedge clk) begin
        if (rd_enable[p]) begin
          data_reg <= (position < `WP_BT_POS) ? table_reg[index] : {ENABLE_W{1'b1}};
        end
      end

      assign rd_data[p*ENABLE_W+:ENABLE_W] = data_reg;
    end
  endgenerate

endmodule
