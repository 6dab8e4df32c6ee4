// LDPC edge lists and prefetch
`include "wp_defs.vh"

module wp_ldpc_edges (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        tbl_wr_valid,
    input  wire [      `WP_TSEL_W-1:0] tbl_wr_sel,
    input  wire                        tbl_wr_bank,
    input  wire [     `WP_TADDR_W-1:0] tbl_wr_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    // Edge words leave reserved bits between their fields
    input  wire [                31:0] tbl_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        restart,
    input  wire                        halt,
    input  wire                        bank,
    input  wire [        `WP_MB_W-1:0] layers,
    input  wire [        `WP_NB_W-1:0] blocks,
    output wire                        head_valid,
    output wire [  `WP_EDGE_COL_W-1:0] head_col,
    output wire [`WP_EDGE_SHIFT_W-1:0] head_shift,
    output wire [  `WP_EDGE_IDX_W-1:0] head_edge,
    output wire [                 5:0] head_pos,
    output wire [                 2:0] head_layer,
    output wire                        head_first,
    output wire                        head_last,
    output wire                        head_iter_last,
    output wire                        head_error,
    output wire [  `WP_EDGE_COL_W-1:0] next_col,
    input  wire                        head_pop
);

  localparam integer EDGE_W = `WP_EDGE_W;
  localparam integer IDX_W = `WP_EDGE_IDX_W;
  localparam integer COL_W = `WP_EDGE_COL_W;
  localparam integer SHIFT_W = `WP_EDGE_SHIFT_W;
  localparam integer POS_W = 6;
  localparam integer LAYER_W = 3;
  localparam integer RAM_ADDR_W = IDX_W + 1;
  localparam integer DEPTH = 4;
  localparam integer PTR_W = 2;
  localparam integer COUNT_W = 3;
  localparam integer ENTRY_W = COL_W + SHIFT_W + IDX_W + POS_W + LAYER_W + 4;
  localparam integer COLUMNS = 1 << COL_W;
  localparam integer LAST_ENTRY_INDEX = `WP_EDGE_MAX - 1;
  localparam integer LAST_POS_INDEX = `WP_LAYER_EDGE_MAX - 1;
  localparam [IDX_W-1:0] LAST_ENTRY = LAST_ENTRY_INDEX[IDX_W-1:0];
  localparam [POS_W-1:0] LAST_POS = LAST_POS_INDEX[POS_W-1:0];
  localparam [COL_W-1:0] MARKER_COL = {COL_W{1'b1}};

  // Entry fields
  localparam integer E_COL_LSB = 0;
  localparam integer E_SHIFT_LSB = E_COL_LSB + COL_W;
  localparam integer E_IDX_LSB = E_SHIFT_LSB + SHIFT_W;
  localparam integer E_POS_LSB = E_IDX_LSB + IDX_W;
  localparam integer E_LAYER_LSB = E_POS_LSB + POS_W;
  localparam integer E_FIRST_BIT = E_LAYER_LSB + LAYER_W;
  localparam integer E_LAST_BIT = E_FIRST_BIT + 1;
  localparam integer E_ITER_LAST_BIT = E_LAST_BIT + 1;
  localparam integer E_ERROR_BIT = E_ITER_LAST_BIT + 1;

  // Table writes
  wire                  entry_wen;
  wire [RAM_ADDR_W-1:0] entry_waddr;
  wire [    EDGE_W-1:0] entry_wdata;
  wire                  table_wen;
  wire [RAM_ADDR_W-1:0] table_waddr;
  wire [    EDGE_W-1:0] table_wdata;
  wire [    EDGE_W-1:0] marker_wdata;
  reg                   marker_valid_reg;
  reg  [RAM_ADDR_W-1:0] marker_addr_reg;

  assign entry_wen = tbl_wr_valid && (tbl_wr_sel == `WP_TSEL_EDGE) && (tbl_wr_addr < `WP_EDGE_MAX);
  assign entry_waddr = {tbl_wr_bank, tbl_wr_addr[IDX_W-1:0]};
  assign entry_wdata[`WP_EDGE_SHIFT_LSB+:SHIFT_W] = tbl_wr_data[`WP_TEDGE_SHIFT_LSB+:SHIFT_W];
  assign entry_wdata[`WP_EDGE_COL_LSB+:COL_W] = tbl_wr_data[`WP_TEDGE_COL_LSB+:COL_W];
  assign entry_wdata[`WP_EDGE_END_BIT] = tbl_wr_data[`WP_TEDGE_END_BIT];

  assign marker_wdata[`WP_EDGE_SHIFT_LSB+:SHIFT_W] = {SHIFT_W{1'b0}};
  assign marker_wdata[`WP_EDGE_COL_LSB+:COL_W] = MARKER_COL;
  assign marker_wdata[`WP_EDGE_END_BIT] = 1'b0;

  // Mark the entry after each written entry as the end of the list. Entries are
  // loaded in ascending order, so the next write replaces the marker. The
  // marker valid bit is cleared in every cycle without an entry write and has
  // no reset term, so a marker still lands when reset follows its entry write.
  always @(posedge clk) begin
    marker_valid_reg <= entry_wen && (tbl_wr_addr[IDX_W-1:0] != LAST_ENTRY);
    if (entry_wen) marker_addr_reg <= entry_waddr + 1'b1;
  end

  assign table_wen   = entry_wen || marker_valid_reg;
  assign table_waddr = entry_wen ? entry_waddr : marker_addr_reg;
  assign table_wdata = entry_wen ? entry_wdata : marker_wdata;

  // Prefetch state
  reg                   run_reg;
  reg                   bank_reg;
  reg  [     IDX_W-1:0] addr_reg;
  reg                   read_valid_reg;
  reg  [     IDX_W-1:0] read_addr_reg;
  reg  [     POS_W-1:0] pos_reg;
  reg  [   LAYER_W-1:0] layer_reg;
  reg  [   ENTRY_W-1:0] fifo_reg       [0:DEPTH-1];
  reg  [     PTR_W-1:0] write_ptr_reg;
  reg  [     PTR_W-1:0] read_ptr_reg;
  reg  [   COUNT_W-1:0] count_reg;
  reg  [   COLUMNS-1:0] layer_columns_reg;

  wire                  ram_ren;
  wire [RAM_ADDR_W-1:0] ram_raddr;
  wire [    EDGE_W-1:0] ram_rdata;
  wire                  data_end;
  wire                  data_iter_last;
  wire [     IDX_W-1:0] next_addr;
  wire                  push;
  wire                  pop;
  wire [   ENTRY_W-1:0] push_entry;
  wire [   ENTRY_W-1:0] head_entry;
  wire [     PTR_W-1:0] read_ptr_next;
  wire [     COL_W-1:0] after_head_col;
  wire [     COL_W-1:0] data_col;
  wire                  data_error;

  wp_ram_1r1w #(
      .DEPTH(2 * `WP_EDGE_MAX),
      .WIDTH(EDGE_W)
  ) u_table (
      .clk  (clk),
      .wen  (table_wen),
      .waddr(table_waddr),
      .wdata(table_wdata),
      .ren  (ram_ren),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // Wrap to edge 0 after the last layer of the iteration
  assign data_end = ram_rdata[`WP_EDGE_END_BIT];
  assign data_iter_last = data_end && ({1'b0, layer_reg} == layers - 1'b1);
  assign next_addr = (read_valid_reg && data_iter_last) ? {IDX_W{1'b0}} : addr_reg;

  // Read while the queue has room for every read in flight
  assign ram_ren        = run_reg && !restart && !halt &&
      (count_reg + {{(COUNT_W - 1) {1'b0}}, read_valid_reg} < DEPTH[COUNT_W-1:0]);
  assign ram_raddr = {bank_reg, next_addr};

  assign push = read_valid_reg;
  assign pop = head_pop && (count_reg != 0);

  // Flag an entry that no valid list of the bound code holds
  assign data_col = ram_rdata[`WP_EDGE_COL_LSB+:COL_W];
  assign data_error = (data_col >= blocks) || layer_columns_reg[data_col] ||
      ((pos_reg == LAST_POS) && !data_end) || ((pos_reg == {POS_W{1'b0}}) && data_end);

  assign push_entry[E_COL_LSB+:COL_W] = data_col;
  assign push_entry[E_SHIFT_LSB+:SHIFT_W] = ram_rdata[`WP_EDGE_SHIFT_LSB+:SHIFT_W];
  assign push_entry[E_IDX_LSB+:IDX_W] = read_addr_reg;
  assign push_entry[E_POS_LSB+:POS_W] = pos_reg;
  assign push_entry[E_LAYER_LSB+:LAYER_W] = layer_reg;
  assign push_entry[E_FIRST_BIT] = (pos_reg == {POS_W{1'b0}});
  assign push_entry[E_LAST_BIT] = data_end;
  assign push_entry[E_ITER_LAST_BIT] = data_iter_last;
  assign push_entry[E_ERROR_BIT] = data_error;

  // Address, position and layer counters
  always @(posedge clk) begin
    if (!rst_n || halt) begin
      run_reg        <= 1'b0;
      bank_reg       <= 1'b0;
      read_valid_reg <= 1'b0;
      addr_reg       <= {IDX_W{1'b0}};
      pos_reg        <= {POS_W{1'b0}};
      layer_reg      <= {LAYER_W{1'b0}};
    end else if (restart) begin
      run_reg        <= 1'b1;
      bank_reg       <= bank;
      read_valid_reg <= 1'b0;
      addr_reg       <= {IDX_W{1'b0}};
      pos_reg        <= {POS_W{1'b0}};
      layer_reg      <= {LAYER_W{1'b0}};
    end else begin
      read_valid_reg <= ram_ren;
      if (ram_ren) begin
        read_addr_reg <= next_addr;
        addr_reg      <= next_addr + 1'b1;
      end else if (read_valid_reg && data_iter_last) begin
        addr_reg <= {IDX_W{1'b0}};
      end
      if (read_valid_reg) begin
        if (data_end) begin
          pos_reg   <= {POS_W{1'b0}};
          layer_reg <= data_iter_last ? {LAYER_W{1'b0}} : layer_reg + 1'b1;
        end else begin
          pos_reg <= pos_reg + 1'b1;
        end
      end
    end
  end

  // Columns read so far in the current layer
  always @(posedge clk) begin
    if (!rst_n || halt || restart) begin
      layer_columns_reg <= {COLUMNS{1'b0}};
    end else if (read_valid_reg) begin
      if (data_end) layer_columns_reg <= {COLUMNS{1'b0}};
      else layer_columns_reg[data_col] <= 1'b1;
    end
  end

  // Edge queue
  always @(posedge clk) begin
    if (!rst_n || halt || restart) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
    end else begin
      if (push) write_ptr_reg <= write_ptr_reg + 1'b1;
      if (pop) read_ptr_reg <= read_ptr_reg + 1'b1;
      count_reg <= count_reg + {2'd0, push} - {2'd0, pop};
    end
  end

  always @(posedge clk) begin
    if (push) fifo_reg[write_ptr_reg] <= push_entry;
  end

  assign head_entry = fifo_reg[read_ptr_reg];

  // Give the next cycle's head column, so that the APP read address can be registered
  assign read_ptr_next = read_ptr_reg + {{(PTR_W - 1) {1'b0}}, pop};
  assign after_head_col = fifo_reg[read_ptr_next][E_COL_LSB+:COL_W];
  assign next_col       = (count_reg == {{(COUNT_W - 1) {1'b0}}, pop}) ?
      push_entry[E_COL_LSB+:COL_W] : after_head_col;
  assign head_valid = (count_reg != 0);
  assign head_col = head_entry[E_COL_LSB+:COL_W];
  assign head_shift = head_entry[E_SHIFT_LSB+:SHIFT_W];
  assign head_edge = head_entry[E_IDX_LSB+:IDX_W];
  assign head_pos = head_entry[E_POS_LSB+:POS_W];
  assign head_layer = head_entry[E_LAYER_LSB+:LAYER_W];
  assign head_first = head_entry[E_FIRST_BIT];
  assign head_last = head_entry[E_LAST_BIT];
  assign head_iter_last = head_entry[E_ITER_LAST_BIT];
  assign head_error = head_entry[E_ERROR_BIT];

endmodule
