// QC-LDPC encoder
`include "wp_defs.vh"

module wp_ldpc_enc (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     tbl_wr_valid,
    input  wire [   `WP_TSEL_W-1:0] tbl_wr_sel,
    input  wire                     tbl_wr_bank,
    input  wire [  `WP_TADDR_W-1:0] tbl_wr_addr,
    input  wire [             31:0] tbl_wr_data,
    input  wire                     enc_start,
    input  wire [     `WP_NB_W-1:0] enc_nb,
    input  wire [     `WP_MB_W-1:0] enc_mb,
    input  wire                     enc_ebank,
    input  wire                     enc_abort,
    output wire                     enc_busy,
    output wire                     enc_done,
    output wire                     enc_list_short,
    output wire                     buf_en,
    output wire                     buf_we,
    output wire [    `WP_BLK_W-1:0] buf_addr,
    output wire [        `WP_Z-1:0] buf_wdata,
    input  wire [        `WP_Z-1:0] buf_rdata
);

  localparam integer Z = `WP_Z;
  localparam integer EDGE_ADDR_W = `WP_EDGE_IDX_W + 1;
  localparam integer ROTATE_DELAY = 3;
  localparam integer LAST_ENTRY_INDEX = `WP_EDGE_MAX - 1;
  localparam [`WP_EDGE_IDX_W-1:0] LAST_ENTRY = LAST_ENTRY_INDEX[`WP_EDGE_IDX_W-1:0];
  localparam [`WP_EDGE_COL_W-1:0] MARKER_COL = {`WP_EDGE_COL_W{1'b1}};

  // Controller states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SUM = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_SEED = 3'd3;
  localparam [2:0] ST_FIRST = 3'd4;
  localparam [2:0] ST_CHAIN_READ = 3'd5;
  localparam [2:0] ST_CHAIN_WRITE = 3'd6;
  localparam [2:0] ST_LAST = 3'd7;

  // Edge-list copy, both banks. The entry format leaves bits of the bus word unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] table_data = tbl_wr_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire edge_write = tbl_wr_valid && tbl_wr_sel == `WP_TSEL_EDGE &&
      tbl_wr_addr < `WP_EDGE_MAX;
  wire param_write = tbl_wr_valid && tbl_wr_sel == `WP_TSEL_EDGE &&
      tbl_wr_addr == `WP_EDGE_PARAM_ADDR;
  wire [`WP_EDGE_W-1:0] edge_wdata = {
    table_data[`WP_TEDGE_END_BIT],
    table_data[`WP_TEDGE_COL_LSB+:`WP_EDGE_COL_W],
    table_data[`WP_TEDGE_SHIFT_LSB+:`WP_EDGE_SHIFT_W]
  };

  wire                       edge_ren;
  wire [EDGE_ADDR_W-1:0]     edge_raddr;
  wire [ `WP_EDGE_W-1:0]     edge_rdata;
  wire [EDGE_ADDR_W-1:0]     edge_waddr = {tbl_wr_bank, tbl_wr_addr[`WP_EDGE_IDX_W-1:0]};
  wire [ `WP_EDGE_W-1:0]     marker_wdata;
  reg                        marker_valid_reg;
  reg  [EDGE_ADDR_W-1:0]     marker_addr_reg;

  assign marker_wdata[`WP_EDGE_SHIFT_LSB+:`WP_EDGE_SHIFT_W] = {`WP_EDGE_SHIFT_W{1'b0}};
  assign marker_wdata[`WP_EDGE_COL_LSB+:`WP_EDGE_COL_W] = MARKER_COL;
  assign marker_wdata[`WP_EDGE_END_BIT] = 1'b0;

  // Mark the entry after each written entry as the end of the list, as the
  // decoder's copy does. The marker valid bit has no reset term, so a marker
  // still lands when reset follows its entry write.
  always @(posedge clk) begin
    marker_valid_reg <= edge_write && (tbl_wr_addr[`WP_EDGE_IDX_W-1:0] != LAST_ENTRY);
    if (edge_write) marker_addr_reg <= edge_waddr + 1'b1;
  end

  wp_ram_1r1w #(
      .DEPTH(2 * `WP_EDGE_MAX),
      .WIDTH(`WP_EDGE_W)
  ) u_edges (
      .clk  (clk),
      .wen  (edge_write || marker_valid_reg),
      .waddr(edge_write ? edge_waddr : marker_addr_reg),
      .wdata(edge_write ? edge_wdata : marker_wdata),
      .ren  (edge_ren),
      .raddr(edge_raddr),
      .rdata(edge_rdata)
  );

  // Parity parameters stored with each bank, table data with no reset
  reg [`WP_EDGE_SHIFT_W-1:0] pshift_mem[0:1];
  reg [       `WP_PROW_W-1:0] prow_mem  [0:1];

  always @(posedge clk) begin
    if (param_write) begin
      pshift_mem[tbl_wr_bank] <= table_data[`WP_PARAM_PSHIFT_LSB+:`WP_EDGE_SHIFT_W];
      prow_mem[tbl_wr_bank]   <= table_data[`WP_PARAM_PROW_LSB+:`WP_PROW_W];
    end
  end

  // Sector settings
  reg  [                 2:0] state_reg;
  reg  [        `WP_NB_W-1:0] nsys_reg;
  reg  [        `WP_MB_W-1:0] mb_reg;
  reg                         bank_reg;
  reg  [`WP_EDGE_SHIFT_W-1:0] pshift_reg;
  reg  [      `WP_PROW_W-1:0] prow_reg;

  // Edge walk
  reg  [  `WP_EDGE_IDX_W-1:0] edge_idx_reg;
  reg                         edge_last_reg;
  reg                         list_end_reg;
  reg                         list_short_reg;
  reg                         e1_valid_reg;
  reg  [        `WP_MB_W-1:0] layer_reg;
  reg  [                 1:0] seed_count_reg;

  wire [`WP_EDGE_SHIFT_W-1:0] e1_shift = edge_rdata[`WP_EDGE_SHIFT_LSB+:`WP_EDGE_SHIFT_W];
  wire [  `WP_EDGE_COL_W-1:0] e1_col = edge_rdata[`WP_EDGE_COL_LSB+:`WP_EDGE_COL_W];
  wire                        e1_end = edge_rdata[`WP_EDGE_END_BIT];
  wire                        e1_sys = e1_col < nsys_reg;
  wire                        e1_marker = e1_valid_reg && e1_col == MARKER_COL;

  // Close every layer past the end of the loaded list as an empty one, so that
  // no stale entry of an earlier, longer load reaches the parity
  wire list_end = list_end_reg || e1_marker || (edge_last_reg && !e1_valid_reg);

  // Stop issuing at a layer end, so that the layer sum is written alone
  wire layer_closing = (e1_valid_reg && e1_end) || (state_reg == ST_SUM && list_end);
  wire issue = state_reg == ST_SUM && !layer_closing && !edge_last_reg;
  wire layer_short = state_reg == ST_SUM && layer_closing && !(e1_valid_reg && e1_end);

  assign edge_ren   = issue;
  assign edge_raddr = {bank_reg, edge_idx_reg};

  // Systematic block pipeline: read, rotate, accumulate
  reg                         rd_valid_reg;
  reg                         rd_end_reg;
  reg  [`WP_EDGE_SHIFT_W-1:0] rd_shift_reg;
  reg  [    ROTATE_DELAY-1:0] rot_valid_reg;
  reg  [    ROTATE_DELAY-1:0] rot_end_reg;
  reg  [               Z-1:0] acc_reg;
  reg  [               Z-1:0] p0_reg;
  reg  [               Z-1:0] prev_reg;
  reg  [               Z-1:0] lambda0_reg;
  reg                         done_reg;

  wire                        sum_fetch = state_reg == ST_SUM && e1_valid_reg;
  wire                        sum_read = sum_fetch && e1_sys;
  wire                        seed_issue = state_reg == ST_SEED && seed_count_reg == 2'd0;
  wire [               Z-1:0] rot_out;

  // Parity edges enter the rotator as zeros, and the seed step rotates P0
  wire [               Z-1:0] rot_in = seed_issue ? p0_reg :
      (rd_valid_reg ? buf_rdata : {Z{1'b0}});
  wire [`WP_EDGE_SHIFT_W-1:0] rot_shift = seed_issue ? pshift_reg : rd_shift_reg;

  wp_ldpc_rotate #(
      .LANES  (Z),
      .LANE_W (1),
      .SHIFT_W(`WP_EDGE_SHIFT_W),
      .INVERSE(0)
  ) u_rotate (
      .clk    (clk),
      .s_shift(rot_shift),
      .s_data (rot_in),
      .m_data (rot_out)
  );

  wire                rot_valid = rot_valid_reg[ROTATE_DELAY-1];
  wire                rot_end = rot_end_reg[ROTATE_DELAY-1];
  wire [       Z-1:0] layer_sum = acc_reg ^ rot_out;
  wire                sum_write = rot_valid && rot_end;
  wire [`WP_MB_W-1:0] mb_last = mb_reg - 1'b1;
  wire                prow_hit = layer_reg == {1'b0, prow_reg};
  wire [       Z-1:0] chain_next = buf_rdata ^ prev_reg ^ (prow_hit ? p0_reg : {Z{1'b0}});

  // Apply the parity pattern to the final parity writes only, because the
  // chain reads the layer sums back and works on the plain parity
  wire                pattern_write = state_reg == ST_FIRST || state_reg == ST_CHAIN_WRITE ||
      state_reg == ST_LAST;
  wire [         2:0] pattern_index = (state_reg == ST_FIRST) ? 3'd0 :
      (state_reg == ST_LAST) ? mb_last[2:0] : layer_reg[2:0];
  wire [       Z-1:0] pattern_mask;

  wp_ldpc_mask #(
      .LANES(Z)
  ) u_pattern (
      .parity(pattern_write),
      .index (pattern_index),
      .mask  (pattern_mask)
  );

  // Buffer port. The edge entry drives the address before its column is known
  // to be systematic, and the compare gates only the enable, because the
  // address leaves the unit late in the cycle.
  reg                 port_en;
  reg                 port_we;
  reg [`WP_BLK_W-1:0] port_addr;
  reg [        Z-1:0] port_wdata;

  always @(*) begin
    port_en    = 1'b0;
    port_we    = 1'b0;
    port_addr  = {`WP_BLK_W{1'b0}};
    port_wdata = {Z{1'b0}};
    if (sum_write) begin
      port_en    = 1'b1;
      port_we    = 1'b1;
      port_addr  = nsys_reg + {3'd0, layer_reg};
      port_wdata = layer_sum;
    end else if (sum_fetch) begin
      port_en   = e1_sys;
      port_addr = e1_col;
    end else if (seed_issue) begin
      port_en   = 1'b1;
      port_addr = nsys_reg;
    end else if (state_reg == ST_FIRST) begin
      port_en    = 1'b1;
      port_we    = 1'b1;
      port_addr  = nsys_reg;
      port_wdata = p0_reg ^ pattern_mask;
    end else if (state_reg == ST_CHAIN_READ) begin
      port_en   = 1'b1;
      port_addr = nsys_reg + {3'd0, layer_reg};
    end else if (state_reg == ST_CHAIN_WRITE) begin
      port_en    = 1'b1;
      port_we    = 1'b1;
      port_addr  = nsys_reg + {3'd0, layer_reg};
      port_wdata = prev_reg ^ pattern_mask;
    end else if (state_reg == ST_LAST) begin
      port_en    = 1'b1;
      port_we    = 1'b1;
      port_addr  = nsys_reg + {3'd0, mb_last};
      port_wdata = prev_reg ^ pattern_mask;
    end
  end

  // Pipeline and walk
  always @(posedge clk) begin
    if (!rst_n || enc_abort) begin
      state_reg      <= ST_IDLE;
      nsys_reg       <= {`WP_NB_W{1'b0}};
      mb_reg         <= {`WP_MB_W{1'b0}};
      bank_reg       <= 1'b0;
      pshift_reg     <= {`WP_EDGE_SHIFT_W{1'b0}};
      prow_reg       <= {`WP_PROW_W{1'b0}};
      edge_idx_reg   <= {`WP_EDGE_IDX_W{1'b0}};
      edge_last_reg  <= 1'b0;
      list_end_reg   <= 1'b0;
      list_short_reg <= 1'b0;
      e1_valid_reg   <= 1'b0;
      layer_reg      <= {`WP_MB_W{1'b0}};
      seed_count_reg <= 2'd0;
      rd_valid_reg   <= 1'b0;
      rd_end_reg     <= 1'b0;
      rd_shift_reg   <= {`WP_EDGE_SHIFT_W{1'b0}};
      rot_valid_reg  <= {ROTATE_DELAY{1'b0}};
      rot_end_reg    <= {ROTATE_DELAY{1'b0}};
      acc_reg        <= {Z{1'b0}};
      p0_reg         <= {Z{1'b0}};
      prev_reg       <= {Z{1'b0}};
      lambda0_reg    <= {Z{1'b0}};
      done_reg       <= 1'b0;
    end else begin
      done_reg <= 1'b0;

      // Edge read stage
      e1_valid_reg <= issue;
      if (issue) begin
        edge_idx_reg  <= edge_idx_reg + 1'b1;
        edge_last_reg <= &edge_idx_reg;
      end

      // Remember the end of the list and report a list short of layers once
      if (state_reg == ST_SUM && list_end) list_end_reg <= 1'b1;
      if (layer_short) list_short_reg <= 1'b1;

      // Block read stage, a parity edge that ends a layer still closes it
      rd_valid_reg  <= sum_read;
      rd_end_reg    <= state_reg == ST_SUM && layer_closing;
      rd_shift_reg  <= e1_shift;
      rot_valid_reg <= {rot_valid_reg[ROTATE_DELAY-2:0], rd_valid_reg || rd_end_reg};
      rot_end_reg   <= {rot_end_reg[ROTATE_DELAY-2:0], rd_end_reg};

      // Accumulate each layer and fold it into P0
      if (rot_valid) begin
        if (rot_end) begin
          acc_reg <= {Z{1'b0}};
          p0_reg  <= p0_reg ^ layer_sum;
        end else begin
          acc_reg <= layer_sum;
        end
      end

      case (state_reg)
        ST_IDLE: begin
          if (enc_start) begin
            nsys_reg      <= enc_nb - {3'd0, enc_mb};
            mb_reg        <= enc_mb;
            bank_reg      <= enc_ebank;
            pshift_reg    <= pshift_mem[enc_ebank];
            prow_reg      <= prow_mem[enc_ebank];
            edge_idx_reg   <= {`WP_EDGE_IDX_W{1'b0}};
            edge_last_reg  <= 1'b0;
            list_end_reg   <= 1'b0;
            list_short_reg <= 1'b0;
            layer_reg      <= {`WP_MB_W{1'b0}};
            acc_reg       <= {Z{1'b0}};
            p0_reg        <= {Z{1'b0}};
            if (enc_mb == {`WP_MB_W{1'b0}}) begin
              done_reg <= 1'b1;
            end else begin
              state_reg <= ST_SUM;
            end
          end
        end

        // Walk one layer, then wait for its sum to be written
        ST_SUM: begin
          if (layer_closing) state_reg <= ST_DRAIN;
        end

        ST_DRAIN: begin
          if (sum_write && layer_reg != mb_last) begin
            layer_reg <= layer_reg + 1'b1;
            state_reg <= ST_SUM;
          end else if (sum_write) begin
            seed_count_reg <= 2'd0;
            state_reg      <= ST_SEED;
          end
        end

        // Read the first layer sum while P0 rotates by PSHIFT
        ST_SEED: begin
          seed_count_reg <= seed_count_reg + 1'b1;
          if (seed_count_reg == 2'd1) begin
            lambda0_reg <= buf_rdata;
          end
          if (seed_count_reg == 2'd3) begin
            prev_reg  <= lambda0_reg ^ rot_out;
            state_reg <= ST_FIRST;
          end
        end

        // P0 replaces the first layer sum
        ST_FIRST: begin
          if (mb_reg == 4'd1) begin
            done_reg  <= 1'b1;
            state_reg <= ST_IDLE;
          end else if (mb_reg == 4'd2) begin
            state_reg <= ST_LAST;
          end else begin
            layer_reg <= 4'd1;
            state_reg <= ST_CHAIN_READ;
          end
        end

        // Read layer sum j, then write P(j) over it and form P(j+1)
        ST_CHAIN_READ: begin
          state_reg <= ST_CHAIN_WRITE;
        end

        ST_CHAIN_WRITE: begin
          prev_reg <= chain_next;
          if (layer_reg + 1'b1 == mb_last) begin
            state_reg <= ST_LAST;
          end else begin
            layer_reg <= layer_reg + 1'b1;
            state_reg <= ST_CHAIN_READ;
          end
        end

        ST_LAST: begin
          done_reg  <= 1'b1;
          state_reg <= ST_IDLE;
        end

        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  assign buf_en         = port_en && !enc_abort;
  assign buf_we         = port_we;
  assign buf_addr       = port_addr;
  assign buf_wdata      = port_wdata;
  assign enc_busy       = state_reg != ST_IDLE;
  assign enc_done       = done_reg;
  assign enc_list_short = layer_short && !list_short_reg && !enc_abort;

endmodule
