// Table bank control
`include "wp_defs.vh"

module wp_ctrl_tables (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   open_req,
    input  wire                   close_req,
    input  wire [ `WP_TSEL_W-1:0] cmd_table,
    input  wire                   cmd_bank,
    input  wire                   write_req,
    input  wire [ `WP_TSEL_W-1:0] write_table,
    input  wire                   write_param,
    input  wire [`WP_TADDR_W-1:0] write_index,
    input  wire [           31:0] write_data,
    input  wire [            5:0] bank_use,
    input  wire [            5:0] active_uses,
    input  wire [            5:0] armed_uses,
    output wire                   refused,
    output wire [            5:0] bank_open,
    output wire                   load_error,
    output wire                   error_event,
    output wire                   dup_error,
    output wire                   tbl_wr_valid,
    output wire [ `WP_TSEL_W-1:0] tbl_wr_sel,
    output wire                   tbl_wr_bank,
    output wire [`WP_TADDR_W-1:0] tbl_wr_addr,
    output wire [           31:0] tbl_wr_data,
    output wire                   tbl_open,
    output wire [ `WP_TSEL_W-1:0] tbl_open_sel,
    output wire                   tbl_open_bank,
    input  wire                   tbl_dup_err
);

  localparam integer BANKS = 6;
  localparam integer COUNT_W = `WP_EDGE_IDX_W + 1;
  localparam integer LAYER_COUNT_W = 4;
  localparam integer LAYER_EDGE_W = 7;
  localparam [LAYER_COUNT_W-1:0] LAYER_LIMIT = `WP_MB_MAX;
  localparam [LAYER_EDGE_W-1:0] LAYER_EDGE_LIMIT = `WP_LAYER_EDGE_MAX;
  localparam [`WP_TSEL_W-1:0] TABLE_NONE = 2'd3;

  reg [5:0] open_reg;
  reg [5:0] error_reg;

  // Edge-list load tracking
  reg [COUNT_W-1:0] edge_count_reg;
  reg [LAYER_COUNT_W-1:0] layer_count_reg;
  reg [LAYER_EDGE_W-1:0] layer_edges_reg;
  reg last_end_reg;

  // Duplicate found for the previous codebook write, by bank
  wire [5:0] dup_now;

  // Bank addressed by a command
  wire cmd_table_ok = cmd_table != TABLE_NONE;
  wire [1:0] cmd_table_safe = cmd_table_ok ? cmd_table : `WP_TSEL_EDGE;
  wire [2:0] cmd_index = {cmd_table_safe, cmd_bank};
  wire [2:0] other_index = {cmd_table_safe, !cmd_bank};
  wire bank_busy = bank_use[cmd_index] || active_uses[cmd_index] || armed_uses[cmd_index];
  wire open_refused = !cmd_table_ok || bank_busy || open_reg[other_index];
  wire edge_incomplete = cmd_table == `WP_TSEL_EDGE &&
      (edge_count_reg == {COUNT_W{1'b0}} || !last_end_reg);
  wire close_refused = !cmd_table_ok || !open_reg[cmd_index] || error_reg[cmd_index] ||
      dup_now[cmd_index] || edge_incomplete;

  // Open bank of the written table
  wire write_table_ok = write_table != TABLE_NONE;
  wire [1:0] write_table_safe = write_table_ok ? write_table : `WP_TSEL_EDGE;
  wire [2:0] write_low = {write_table_safe, 1'b0};
  wire [2:0] write_high = {write_table_safe, 1'b1};
  wire write_open = write_table_ok && (open_reg[write_low] || open_reg[write_high]);
  wire write_bank = open_reg[write_high];
  wire [2:0] write_bank_index = {write_table_safe, write_bank};

  assign refused = (open_req && open_refused) || (close_req && close_refused) ||
      (write_req && !write_open);

  wire open_accept = open_req && !open_refused;
  wire close_accept = close_req && !close_refused;
  wire write_accept = write_req && write_open;
  wire edge_entry = write_accept && write_table == `WP_TSEL_EDGE && !write_param;

  // Check an edge-list entry against the load rules
  wire entry_end = write_data[`WP_TEDGE_END_BIT];
  wire entry_out_of_order = {1'b0, write_index[`WP_EDGE_IDX_W-1:0]} != edge_count_reg ||
      write_index[`WP_TADDR_W-1:`WP_EDGE_IDX_W] != 1'b0;
  wire entry_too_many_layers = layer_count_reg == LAYER_LIMIT;
  wire entry_layer_full = layer_edges_reg == LAYER_EDGE_LIMIT;
  wire entry_error = entry_out_of_order || entry_too_many_layers || entry_layer_full;

  // A duplicate codeword is reported in the cycle after its write is on the bus
  reg wr_valid_reg;
  reg [`WP_TSEL_W-1:0] wr_sel_reg;
  reg wr_bank_reg;
  reg [`WP_TADDR_W-1:0] wr_addr_reg;
  reg [31:0] wr_data_reg;
  reg dup_check_reg;
  reg dup_bank_reg;
  wire dup_event = dup_check_reg && tbl_dup_err;
  wire [2:0] dup_index = {2'd1, dup_bank_reg};
  wire edge_event = edge_entry && entry_error;

  assign dup_now = dup_event ? (6'd1 << dup_index) : 6'd0;

  // Bank state
  integer bank;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg  <= 6'd0;
      error_reg <= 6'd0;
    end else begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (open_accept && cmd_index == bank[2:0]) begin
          open_reg[bank]  <= 1'b1;
          error_reg[bank] <= 1'b0;
        end else begin
          if (close_accept && cmd_index == bank[2:0]) begin
            open_reg[bank] <= 1'b0;
          end
          if ((dup_event && dup_index == bank[2:0]) ||
              (edge_event && write_bank_index == bank[2:0])) begin
            error_reg[bank] <= 1'b1;
          end
        end
      end
    end
  end

  // Edge-list tracking
  always @(posedge clk) begin
    if (!rst_n) begin
      edge_count_reg  <= {COUNT_W{1'b0}};
      layer_count_reg <= {LAYER_COUNT_W{1'b0}};
      layer_edges_reg <= {LAYER_EDGE_W{1'b0}};
      last_end_reg    <= 1'b0;
    end else if (open_accept && cmd_table == `WP_TSEL_EDGE) begin
      edge_count_reg  <= {COUNT_W{1'b0}};
      layer_count_reg <= {LAYER_COUNT_W{1'b0}};
      layer_edges_reg <= {LAYER_EDGE_W{1'b0}};
      last_end_reg    <= 1'b0;
    end else if (edge_entry && !entry_error) begin
      edge_count_reg <= edge_count_reg + 1'b1;
      last_end_reg   <= entry_end;
      if (entry_end) begin
        layer_count_reg <= layer_count_reg + 1'b1;
        layer_edges_reg <= {LAYER_EDGE_W{1'b0}};
      end else begin
        layer_edges_reg <= layer_edges_reg + 1'b1;
      end
    end
  end

  // Table write bus
  always @(posedge clk) begin
    if (!rst_n) begin
      dup_check_reg <= 1'b0;
      dup_bank_reg  <= 1'b0;
    end else begin
      dup_check_reg <= wr_valid_reg && wr_sel_reg == `WP_TSEL_CODEBOOK;
      dup_bank_reg  <= wr_bank_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
      wr_sel_reg   <= `WP_TSEL_EDGE;
      wr_bank_reg  <= 1'b0;
      wr_addr_reg  <= {`WP_TADDR_W{1'b0}};
      wr_data_reg  <= 32'd0;
    end else begin
      wr_valid_reg <= write_accept;
      if (write_accept) begin
        wr_sel_reg  <= write_table;
        wr_bank_reg <= write_bank;
        wr_addr_reg <= write_param ? {`WP_TADDR_W{1'b1}} : write_index;
        wr_data_reg <= write_data;
      end
    end
  end

  // Open pulse
  reg                  open_pulse_reg;
  reg [`WP_TSEL_W-1:0] open_sel_reg;
  reg                  open_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_pulse_reg <= 1'b0;
      open_sel_reg   <= `WP_TSEL_EDGE;
      open_bank_reg  <= 1'b0;
    end else begin
      open_pulse_reg <= open_accept;
      if (open_accept) begin
        open_sel_reg  <= cmd_table;
        open_bank_reg <= cmd_bank;
      end
    end
  end

  assign bank_open     = open_reg;
  assign load_error    = |(open_reg & (error_reg | dup_now));
  assign error_event   = dup_event || edge_event;
  assign dup_error     = |(open_reg & dup_now);

  assign tbl_wr_valid  = wr_valid_reg;
  assign tbl_wr_sel    = wr_sel_reg;
  assign tbl_wr_bank   = wr_bank_reg;
  assign tbl_wr_addr   = wr_addr_reg;
  assign tbl_wr_data   = wr_data_reg;
  assign tbl_open      = open_pulse_reg;
  assign tbl_open_sel  = open_sel_reg;
  assign tbl_open_bank = open_bank_reg;

endmodule
