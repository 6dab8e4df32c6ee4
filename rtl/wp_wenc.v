// Write encoder and write buffers
`include "wp_defs.vh"

module wp_wenc (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [            63:0] s_axis_tdata,
    input  wire                    s_axis_tlast,
    input  wire                    s_axis_tvalid,
    output wire                    s_axis_tready,
    input  wire [ `WP_WBIND_W-1:0] write_bind,
    input  wire                    tbl_wr_valid,
    input  wire [  `WP_TSEL_W-1:0] tbl_wr_sel,
    input  wire                    tbl_wr_bank,
    input  wire [ `WP_TADDR_W-1:0] tbl_wr_addr,
    input  wire [            31:0] tbl_wr_data,
    input  wire                    dp_flush,
    output wire                    enc_start,
    output wire [    `WP_NB_W-1:0] enc_nb,
    output wire [    `WP_MB_W-1:0] enc_mb,
    output wire                    enc_ebank,
    output wire                    enc_abort,
    input  wire                    enc_busy,
    input  wire                    enc_done,
    input  wire                    enc_buf_en,
    input  wire                    enc_buf_we,
    input  wire [   `WP_BLK_W-1:0] enc_buf_addr,
    input  wire [       `WP_Z-1:0] enc_buf_wdata,
    output wire [       `WP_Z-1:0] enc_buf_rdata,
    output wire                    out_start,
    output wire [ `WP_WBIND_W-1:0] out_bind,
    output wire [ `WP_WSEQ_W-1:0] out_seq,
    input  wire                    out_busy,
    input  wire                    out_release,
    input  wire                    out_rd_en,
    input  wire [   `WP_BLK_W-1:0] out_rd_addr,
    output wire [       `WP_Z-1:0] out_rd_data,
    output wire [ `WP_WSEQS-1:0] killed,
    output wire [ `WP_WSEQ_W-1:0] next_seq,
    input  wire                    drain_valid,
    input  wire [ `WP_WSEQ_W-1:0] drain_seq,
    input  wire [ `WP_WSEQ_W-1:0] phy_seq,
    input  wire [            15:0] wdone,
    output wire [            31:0] wr_status,
    output wire [             5:0] write_bank_use,
    output wire                    fault_short,
    output wire                    fault_long
);

  localparam integer Z = `WP_Z;
  localparam integer BUFS = `WP_WBUFS;

  // Buffer states
  localparam [2:0] BUF_FREE = 3'd0;
  localparam [2:0] BUF_FILL = 3'd1;
  localparam [2:0] BUF_ENCQ = 3'd2;
  localparam [2:0] BUF_ENC = 3'd3;
  localparam [2:0] BUF_READY = 3'd4;
  localparam [2:0] BUF_OUT = 3'd5;

  // Sector sequence and buffer ownership
  reg  [       3*BUFS-1:0] buf_state_reg;
  reg  [`WP_WSEQ_W*BUFS-1:0] buf_seq_reg;
  reg  [`WP_WBIND_W*BUFS-1:0] buf_bind_reg;
  reg  [`WP_WSEQ_W-1:0] next_seq_reg;
  reg  [`WP_WSEQ_W-1:0] fill_seq_reg;
  reg  [`WP_WSEQ_W-1:0] enc_seq_reg;
  reg  [`WP_WSEQ_W-1:0] out_seq_reg;
  reg  [`WP_WSEQS-1:0] killed_reg;
  reg                      enc_running_reg;
  reg                      out_buf_reg;

  wire                     alloc;
  wire                     next_buf = next_seq_reg[0];
  wire                     fill_buf = fill_seq_reg[0];
  wire                     fill_done;
  wire                     alloc_ok = buf_state_reg[3*(next_buf)+:3] == BUF_FREE;
  wire                     cur_killed = killed_reg[fill_seq_reg];

  // Intake into the buffer being filled
  wire                     in_wr_en;
  wire [    `WP_BLK_W-1:0] in_wr_addr;
  wire [            Z-1:0] in_wr_data;
  wire                     discard;

  wp_wenc_intake u_intake (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .write_bind   (write_bind),
      .tbl_wr_valid (tbl_wr_valid),
      .tbl_wr_sel   (tbl_wr_sel),
      .tbl_wr_bank  (tbl_wr_bank),
      .tbl_wr_addr  (tbl_wr_addr),
      .tbl_wr_data  (tbl_wr_data),
      .dp_flush     (dp_flush),
      .alloc_ok     (alloc_ok),
      .cur_killed   (cur_killed),
      .alloc        (alloc),
      .fill_done    (fill_done),
      .wr_en        (in_wr_en),
      .wr_addr      (in_wr_addr),
      .wr_data      (in_wr_data),
      .discard      (discard),
      .fault_short  (fault_short),
      .fault_long   (fault_long)
  );

  // Stage hand-offs
  wire       enc_buf = enc_seq_reg[0];
  wire       out_buf = out_seq_reg[0];
  wire       enc_exists = enc_seq_reg != next_seq_reg;
  wire       out_exists = out_seq_reg != next_seq_reg;
  wire       enc_go = enc_exists && !killed_reg[enc_seq_reg] && !enc_running_reg && !enc_busy &&
      buf_state_reg[3*(enc_buf)+:3] == BUF_ENCQ && buf_seq_reg[`WP_WSEQ_W*enc_buf+:`WP_WSEQ_W] == enc_seq_reg;
  wire       enc_skip = enc_exists && killed_reg[enc_seq_reg];
  wire       out_go = out_exists && !killed_reg[out_seq_reg] && !out_busy &&
      buf_state_reg[3*(out_buf)+:3] == BUF_READY && buf_seq_reg[`WP_WSEQ_W*out_buf+:`WP_WSEQ_W] == out_seq_reg;
  wire       out_skip = out_exists && killed_reg[out_seq_reg];
  wire       out_free = out_release && buf_state_reg[3*(out_buf)+:3] == BUF_OUT &&
      !killed_reg[out_seq_reg];

  integer    b;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (b = 0; b < BUFS; b = b + 1) begin
        buf_state_reg[3*b+:3] <= BUF_FREE;
        buf_seq_reg[`WP_WSEQ_W*b+:`WP_WSEQ_W] <= {`WP_WSEQ_W{1'b0}};
        buf_bind_reg[`WP_WBIND_W*b+:`WP_WBIND_W]  <= {`WP_WBIND_W{1'b0}};
      end
      next_seq_reg    <= {`WP_WSEQ_W{1'b0}};
      fill_seq_reg    <= {`WP_WSEQ_W{1'b0}};
      enc_seq_reg     <= {`WP_WSEQ_W{1'b0}};
      out_seq_reg     <= {`WP_WSEQ_W{1'b0}};
      killed_reg      <= {`WP_WSEQS{1'b0}};
      enc_running_reg <= 1'b0;
      out_buf_reg     <= 1'b0;
    end else begin
      // Drained sectors free their buffers
      for (b = 0; b < BUFS; b = b + 1) begin
        if (buf_state_reg[3*b+:3] != BUF_FREE && killed_reg[buf_seq_reg[`WP_WSEQ_W*b+:`WP_WSEQ_W]]) begin
          buf_state_reg[3*b+:3] <= BUF_FREE;
        end
      end

      // Intake
      if (fill_done && !cur_killed) begin
        buf_state_reg[3*(fill_buf)+:3] <= BUF_ENCQ;
      end

      // Encoder, one sector at a time in order
      if (enc_go) begin
        buf_state_reg[3*(enc_buf)+:3] <= BUF_ENC;
        enc_running_reg        <= 1'b1;
      end
      if (enc_skip) begin
        enc_running_reg <= 1'b0;
        enc_seq_reg     <= enc_seq_reg + 1'b1;
      end else if (enc_done && enc_running_reg) begin
        buf_state_reg[3*(enc_buf)+:3] <= BUF_READY;
        enc_running_reg        <= 1'b0;
        enc_seq_reg            <= enc_seq_reg + 1'b1;
      end

      // Output, one sector at a time in order
      if (out_go) begin
        buf_state_reg[3*(out_buf)+:3] <= BUF_OUT;
        out_buf_reg            <= out_buf;
      end
      if (out_skip) begin
        out_seq_reg <= out_seq_reg + 1'b1;
      end else if (out_free) begin
        buf_state_reg[3*(out_buf)+:3] <= BUF_FREE;
        out_seq_reg            <= out_seq_reg + 1'b1;
      end

      // Kills from the PHY port and the flush, a new sector is never killed
      if (dp_flush) begin
        killed_reg      <= {`WP_WSEQS{1'b1}};
        enc_seq_reg     <= next_seq_reg;
        out_seq_reg     <= next_seq_reg;
        enc_running_reg <= 1'b0;
      end else if (drain_valid) begin
        killed_reg[drain_seq] <= 1'b1;
      end

      // First beat of a sector takes the next buffer
      if (alloc) begin
        buf_state_reg[3*(next_buf)+:3] <= BUF_FILL;
        buf_seq_reg[`WP_WSEQ_W*next_buf+:`WP_WSEQ_W]   <= next_seq_reg;
        buf_bind_reg[`WP_WBIND_W*(next_buf)+:`WP_WBIND_W]  <= write_bind;
        killed_reg[next_seq_reg]       <= 1'b0;
        fill_seq_reg                   <= next_seq_reg;
        next_seq_reg                   <= next_seq_reg + 1'b1;
      end
    end
  end

  // Buffer RAMs, each used by one stage at a time
  wire [     Z*BUFS-1:0] rdata;
  reg  [       BUFS-1:0] port_en;
  reg  [       BUFS-1:0] port_we;
  reg  [`WP_BLK_W*BUFS-1:0] port_addr;
  reg  [     Z*BUFS-1:0] port_wdata;

  always @(*) begin
    port_en    = {BUFS{1'b0}};
    port_we    = {BUFS{1'b0}};
    port_addr  = {`WP_BLK_W * BUFS{1'b0}};
    port_wdata = {Z * BUFS{1'b0}};
    for (b = 0; b < BUFS; b = b + 1) begin
      if (buf_state_reg[3*b+:3] == BUF_FILL) begin
        port_en[b]                       = in_wr_en;
        port_we[b]                       = 1'b1;
        port_addr[`WP_BLK_W*b+:`WP_BLK_W] = in_wr_addr;
        port_wdata[Z*b+:Z]               = in_wr_data;
      end else if (buf_state_reg[3*b+:3] == BUF_ENC) begin
        port_en[b]                       = enc_buf_en;
        port_we[b]                       = enc_buf_we;
        port_addr[`WP_BLK_W*b+:`WP_BLK_W] = enc_buf_addr;
        port_wdata[Z*b+:Z]               = enc_buf_wdata;
      end else if (buf_state_reg[3*b+:3] == BUF_OUT) begin
        port_en[b]                       = out_rd_en;
        port_addr[`WP_BLK_W*b+:`WP_BLK_W] = out_rd_addr;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < BUFS; g = g + 1) begin : g_buf
      wp_ram_sp #(
          .DEPTH(`WP_NB_MAX),
          .WIDTH(Z)
      ) u_ram (
          .clk  (clk),
          .en   (port_en[g]),
          .we   (port_we[g]),
          .addr (port_addr[`WP_BLK_W*g+:`WP_BLK_W]),
          .wdata(port_wdata[Z*g+:Z]),
          .rdata(rdata[Z*g+:Z])
      );
    end
  endgenerate

  // Mask the read data of a buffer that has not been read since reset
  reg     [BUFS-1:0] read_seen_reg;
  reg     [   Z-1:0] enc_rdata;
  reg     [   Z-1:0] out_rdata;
  integer            buffer;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_seen_reg <= {BUFS{1'b0}};
    end else begin
      read_seen_reg <= read_seen_reg | (port_en & ~port_we);
    end
  end

  always @(*) begin
    enc_rdata = {Z{1'b0}};
    out_rdata = {Z{1'b0}};
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
      if (read_seen_reg[buffer] && buffer[0] == enc_buf) begin
        enc_rdata = enc_rdata | rdata[Z*buffer+:Z];
      end
      if (read_seen_reg[buffer] && buffer[0] == out_buf_reg) begin
        out_rdata = out_rdata | rdata[Z*buffer+:Z];
      end
    end
  end

  // Encoder settings of the sector it takes
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`WP_WBIND_W-1:0] enc_bind = buf_bind_reg[`WP_WBIND_W*(enc_buf)+:`WP_WBIND_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // Banks held by buffered sectors
  reg [5:0] bank_use;

  always @(*) begin
    bank_use = 6'd0;
    for (b = 0; b < BUFS; b = b + 1) begin
      if (buf_state_reg[3*b+:3] != BUF_FREE) begin
        bank_use[{2'd0, buf_bind_reg[`WP_WBIND_W*b+`WP_W_EBANK_BIT]}] = 1'b1;
        if (buf_bind_reg[`WP_WBIND_W*b+`WP_W_BC_EN_BIT]) begin
          bank_use[{2'd1, buf_bind_reg[`WP_WBIND_W*b+`WP_W_BC_BANK_BIT]}] = 1'b1;
        end
      end
    end
  end

  // Status
  wire [1:0] held = {1'b0, buf_state_reg[2:0] != BUF_FREE} + {1'b0, buf_state_reg[5:3] != BUF_FREE};

  assign enc_start      = enc_go;
  assign enc_nb         = enc_bind[`WP_W_NB_LSB+:`WP_NB_W];
  assign enc_mb         = enc_bind[`WP_W_MB_LSB+:`WP_MB_W];
  assign enc_ebank      = enc_bind[`WP_W_EBANK_BIT];
  assign enc_abort      = dp_flush || (enc_running_reg && killed_reg[enc_seq_reg]);
  assign enc_buf_rdata  = enc_rdata;
  assign out_start      = out_go;
  assign out_bind       = buf_bind_reg[`WP_WBIND_W*(out_buf)+:`WP_WBIND_W];
  assign out_seq        = out_seq_reg;
  assign out_rd_data    = out_rdata;
  assign killed         = killed_reg;
  assign next_seq       = next_seq_reg;
  assign wr_status      = {wdone, 12'd0, discard, held, phy_seq != next_seq_reg};
  assign write_bank_use = bank_use;

endmodule
