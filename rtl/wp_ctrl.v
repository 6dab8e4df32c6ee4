// Register block and control
`include "wp_defs.vh"

module wp_ctrl (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [              15:0] s_apb_paddr,
    input  wire [              31:0] s_apb_pwdata,
    input  wire [               3:0] s_apb_pstrb,
    input  wire [               2:0] s_apb_pprot,
    output wire [              31:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr,
    output wire                      irq,
    input  wire                      rgate,
    input  wire                      wgate,
    output wire [   `WP_FECFG_W-1:0] fe_cfg,
    output wire [    `WP_BIND_W-1:0] zone_bind,
    output wire [    `WP_TUNE_W-1:0] retry_tune,
    output wire                      hold_en,
    output wire                      dp_flush,
    output wire                      sch_cmd_valid,
    output wire [    `WP_SCMD_W-1:0] sch_cmd_op,
    input  wire                      sch_cmd_done,
    input  wire                      sch_cmd_ok,
    input  wire                      sch_held,
    input  wire [  `WP_TU_SEQ_W-1:0] sch_held_seq,
    input  wire                      sch_busy,
    input  wire [               5:0] bank_use,
    input  wire [     `WP_IRQ_W-1:0] sch_events,
    output wire                      tbl_wr_valid,
    output wire [    `WP_TSEL_W-1:0] tbl_wr_sel,
    output wire                      tbl_wr_bank,
    output wire [   `WP_TADDR_W-1:0] tbl_wr_addr,
    output wire [              31:0] tbl_wr_data,
    output wire                      tbl_open,
    output wire [    `WP_TSEL_W-1:0] tbl_open_sel,
    output wire                      tbl_open_bank,
    input  wire                      tbl_dup_err,
    output wire                      met_snap,
    output wire [`WP_MET_ADDR_W-1:0] met_rd_addr,
    input  wire [              31:0] met_rd_data,
    output wire [   `WP_WBIND_W-1:0] write_bind,
    input  wire [              31:0] wr_status,
    input  wire [  `WP_WFAULT_W-1:0] wr_fault_set
);

  localparam integer ZONE_WORDS = 28;
  localparam integer WORD_W = 5;

  localparam [31:0] ID_VALUE = 32'h5750_0100;

  // Global register word addresses
  localparam [3:0] REG_ID = 4'd0;
  localparam [3:0] REG_CTRL = 4'd1;
  localparam [3:0] REG_CMD = 4'd2;
  localparam [3:0] REG_STATUS = 4'd3;
  localparam [3:0] REG_IRQ_STATUS = 4'd4;
  localparam [3:0] REG_IRQ_ENABLE = 4'd5;

  // Write-path global registers
  localparam [3:0] REG_WSTATUS = 4'd6;
  localparam [3:0] REG_WFAULT = 4'd7;

  // CTRL bits
  localparam integer CTRL_HOLD_EN = 0;
  localparam integer CTRL_FLUSH = 1;

  // Command operations
  localparam [3:0] OP_COMMIT = 4'd1;
  localparam [3:0] OP_OPEN = 4'd2;
  localparam [3:0] OP_CLOSE = 4'd3;
  localparam [3:0] OP_RETRY = 4'd4;
  localparam [3:0] OP_RELEASE = 4'd5;

  // Zone words present in a set
  localparam [31:0] ZONE_WORD_MAP = 32'h0FFF_3FFF;
  localparam [31:0] RETRY_WORD_MAP = 32'h0000_1FF0;

  localparam integer BRANCH_POSITIONS = `WP_BT_POS;

  // Metrics control word and its snapshot bit
  localparam [4:0] MET_CTRL_WORD = 5'd31;
  localparam integer MET_CTRL_SNAP = 0;

  // PPROT carries no meaning for this block
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] unused_pprot = s_apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // Transfer phases
  wire setup = rst_n && s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;
  wire write = s_apb_pwrite;
  wire [15:0] addr = s_apb_paddr;
  wire [31:0] wdata = s_apb_pwdata;
  wire [WORD_W-1:0] zone_word = addr[6:2];

  // Decode address regions
  wire aligned = addr[1:0] == 2'b00;
  wire strobe_ok = s_apb_pstrb == 4'hF;
  wire in_global = addr[15:5] == 11'd0;
  wire in_shadow = addr[15:7] == 9'h002 && ZONE_WORD_MAP[zone_word];
  wire in_active = addr[15:7] == 9'h004 && ZONE_WORD_MAP[zone_word];
  wire in_retry = addr[15:7] == 9'h006 && RETRY_WORD_MAP[zone_word];
  wire in_metrics = addr[15:7] == 9'h008;
  wire in_met_ctrl = in_metrics && addr[6:2] == MET_CTRL_WORD;
  wire in_edge = addr[15:11] == 5'b00010;
  wire in_codebook = addr[15:10] == 6'b000110;
  wire in_branch = addr[15:7] == 9'h038 && addr[6:2] < BRANCH_POSITIONS[4:0];
  wire in_param = addr[15:2] == 14'h0740;
  wire in_window = in_edge || in_codebook || in_branch || in_param;
  wire mapped = aligned && (in_global || in_shadow || in_active || in_retry || in_metrics ||
      in_window);
  wire [3:0] global_reg = {1'b0, addr[4:2]};
  wire global_read_only = global_reg == REG_ID || global_reg == REG_STATUS ||
      global_reg == REG_WSTATUS;
  wire read_only = (in_global && global_read_only) || in_active || (in_metrics && !in_met_ctrl);

  // Faults that do not depend on state
  wire access_fault = !mapped || (write && (read_only || !strobe_ok));
  wire do_write = setup && write && !access_fault;

  // Command decode
  wire [3:0] cmd_op = wdata[3:0];
  wire [`WP_TSEL_W-1:0] cmd_table = wdata[5:4];
  wire cmd_bank = wdata[6];
  wire cmd_write = do_write && in_global && global_reg == REG_CMD;
  wire cmd_known = cmd_op == OP_COMMIT || cmd_op == OP_OPEN || cmd_op == OP_CLOSE ||
      cmd_op == OP_RETRY || cmd_op == OP_RELEASE;
  wire commit_req = cmd_write && cmd_op == OP_COMMIT;
  wire open_req = cmd_write && cmd_op == OP_OPEN;
  wire close_req = cmd_write && cmd_op == OP_CLOSE;
  wire sched_req = cmd_write && (cmd_op == OP_RETRY || cmd_op == OP_RELEASE);

  // Table window decode
  wire table_write = do_write && in_window;
  reg [`WP_TSEL_W-1:0] write_table;
  reg [`WP_TADDR_W-1:0] write_index;

  always @(*) begin
    if (in_codebook) begin
      write_table = `WP_TSEL_CODEBOOK;
      write_index = {2'd0, addr[9:2]};
    end else if (in_branch) begin
      write_table = `WP_TSEL_BRANCH;
      write_index = {5'd0, addr[6:2]};
    end else begin
      write_table = `WP_TSEL_EDGE;
      write_index = {1'b0, addr[10:2]};
    end
  end

  // Zone sets
  wire [ 5:0] shadow_uses;
  wire [ 5:0] active_uses;
  wire [ 5:0] armed_uses;
  wire        armed;
  wire [31:0] shadow_rdata;
  wire [31:0] active_rdata;
  wire [31:0] retry_rdata;
  wire [ 5:0] bank_open;
  wire        commit_refused = |(shadow_uses & bank_open);
  wire        commit = commit_req && !commit_refused;

  wp_ctrl_zone #(
      .ZONE_WORDS(ZONE_WORDS),
      .WORD_W    (WORD_W)
  ) u_zone (
      .clk         (clk),
      .rst_n       (rst_n),
      .rgate       (rgate),
      .wgate       (wgate),
      .shadow_we   (do_write && in_shadow),
      .retry_we    (do_write && in_retry),
      .wr_word     (zone_word),
      .wr_data     (wdata),
      .commit      (commit),
      .rd_word     (zone_word),
      .shadow_rdata(shadow_rdata),
      .active_rdata(active_rdata),
      .retry_rdata (retry_rdata),
      .armed       (armed),
      .shadow_uses (shadow_uses),
      .active_uses (active_uses),
      .armed_uses  (armed_uses),
      .fe_cfg      (fe_cfg),
      .zone_bind   (zone_bind),
      .retry_tune  (retry_tune),
      .write_bind  (write_bind)
  );

  // Table banks
  wire table_refused;
  wire load_error;
  wire table_error_event;
  wire table_dup_error;

  wp_ctrl_tables u_tables (
      .clk          (clk),
      .rst_n        (rst_n),
      .open_req     (open_req),
      .close_req    (close_req),
      .cmd_table    (cmd_table),
      .cmd_bank     (cmd_bank),
      .write_req    (table_write),
      .write_table  (write_table),
      .write_param  (in_param),
      .write_index  (write_index),
      .write_data   (wdata),
      .bank_use     (bank_use),
      .active_uses  (active_uses),
      .armed_uses   (armed_uses),
      .refused      (table_refused),
      .bank_open    (bank_open),
      .load_error   (load_error),
      .error_event  (table_error_event),
      .dup_error    (table_dup_error),
      .tbl_wr_valid (tbl_wr_valid),
      .tbl_wr_sel   (tbl_wr_sel),
      .tbl_wr_bank  (tbl_wr_bank),
      .tbl_wr_addr  (tbl_wr_addr),
      .tbl_wr_data  (tbl_wr_data),
      .tbl_open     (tbl_open),
      .tbl_open_sel (tbl_open_sel),
      .tbl_open_bank(tbl_open_bank),
      .tbl_dup_err  (tbl_dup_err)
  );

  // Transfer outcome
  wire cmd_fault = cmd_write && (!cmd_known || (commit_req && commit_refused));
  wire transfer_error = access_fault || cmd_fault || table_refused;

  // Global registers
  reg hold_en_reg;
  reg flush_reg;
  reg [`WP_IRQ_W-1:0] irq_status_reg;
  reg [`WP_IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;
  reg met_snap_reg;

  wire global_write = do_write && in_global && !cmd_fault;
  wire ctrl_write = global_write && global_reg == REG_CTRL;
  wire irq_clear = global_write && global_reg == REG_IRQ_STATUS;
  wire irq_enable_write = global_write && global_reg == REG_IRQ_ENABLE;

  // Collect interrupt causes
  wire [`WP_IRQ_W-1:0] irq_set = sch_events | ({{(`WP_IRQ_W-1){1'b0}}, table_error_event} <<
      `WP_IRQ_TBLERR) | ({{(`WP_IRQ_W-1){1'b0}}, |wr_fault_set} << `WP_IRQ_WFAULT);
  wire [`WP_IRQ_W-1:0] irq_clear_mask = irq_clear ? wdata[`WP_IRQ_W-1:0] : {`WP_IRQ_W{1'b0}};

  // A duplicate codeword reads in IRQ_STATUS in the cycle it reads in STATUS
  wire [`WP_IRQ_W-1:0] irq_read_bypass = {{(`WP_IRQ_W-1){1'b0}}, table_dup_error} << `WP_IRQ_TBLERR;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_en_reg    <= 1'b0;
      flush_reg      <= 1'b0;
      irq_status_reg <= {`WP_IRQ_W{1'b0}};
      irq_enable_reg <= {`WP_IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
      met_snap_reg   <= 1'b0;
    end else begin
      flush_reg <= ctrl_write && wdata[CTRL_FLUSH];
      met_snap_reg <= do_write && in_met_ctrl && wdata[MET_CTRL_SNAP];
      if (ctrl_write) begin
        hold_en_reg <= wdata[CTRL_HOLD_EN];
      end
      if (irq_enable_write) begin
        irq_enable_reg <= wdata[`WP_IRQ_W-1:0];
      end

      // Set wins over a clear in the same cycle
      irq_status_reg <= (irq_status_reg & ~irq_clear_mask) | irq_set;
      irq_reg        <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // Write fault bits, set wins over a clear
  reg  [`WP_WFAULT_W-1:0] wfault_reg;
  wire                    wfault_clear = global_write && global_reg == REG_WFAULT;
  wire [`WP_WFAULT_W-1:0] wfault_clear_mask =
      wfault_clear ? wdata[`WP_WFAULT_W-1:0] : {`WP_WFAULT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      wfault_reg <= {`WP_WFAULT_W{1'b0}};
    end else begin
      wfault_reg <= (wfault_reg & ~wfault_clear_mask) | wr_fault_set;
    end
  end

  // Select read data
  reg [31:0] read_value;
  wire [`WP_TU_SEQ_W-1:0] held_seq = sch_held ? sch_held_seq : {`WP_TU_SEQ_W{1'b0}};

  always @(*) begin
    read_value = 32'd0;
    if (in_global) begin
      case (global_reg)
        REG_ID:         read_value = ID_VALUE;
        REG_CTRL:       read_value = {31'd0, hold_en_reg};
        REG_STATUS: begin
          read_value = {8'd0, held_seq, 6'd0, load_error, bank_open, sch_busy, sch_held, armed};
        end
        REG_IRQ_STATUS: read_value = {{(32 - `WP_IRQ_W) {1'b0}}, irq_status_reg | irq_read_bypass};
        REG_IRQ_ENABLE: read_value = {{(32 - `WP_IRQ_W) {1'b0}}, irq_enable_reg};
        REG_WSTATUS:    read_value = wr_status;
        REG_WFAULT:     read_value = {{(32 - `WP_WFAULT_W) {1'b0}}, wfault_reg};
        default:        read_value = 32'd0;
      endcase
    end else if (in_shadow) begin
      read_value = shadow_rdata;
    end else if (in_active) begin
      read_value = active_rdata;
    end else if (in_retry) begin
      read_value = retry_rdata;
    end
  end

  // Capture the transfer at its setup phase
  reg         xfer_reg;
  reg         error_reg;
  reg  [31:0] rdata_reg;
  reg         metrics_sel_reg;
  reg         cmd_wait_reg;
  reg         cmd_valid_reg;
  reg         cmd_op_reg;
  reg         cmd_done_reg;
  reg         cmd_ok_reg;

  wire        ready_int = !cmd_wait_reg || cmd_done_reg;
  wire        complete = access && ready_int;

  always @(posedge clk) begin
    if (!rst_n) begin
      xfer_reg        <= 1'b0;
      error_reg       <= 1'b0;
      rdata_reg       <= 32'd0;
      metrics_sel_reg <= 1'b0;
      cmd_wait_reg    <= 1'b0;
      cmd_valid_reg   <= 1'b0;
      cmd_op_reg      <= `WP_SCMD_RETRY;
      cmd_done_reg    <= 1'b0;
      cmd_ok_reg      <= 1'b0;
    end else begin
      cmd_valid_reg <= 1'b0;
      if (setup) begin
        xfer_reg        <= 1'b1;
        error_reg       <= transfer_error;
        rdata_reg       <= (write || access_fault) ? 32'd0 : read_value;
        metrics_sel_reg <= !write && in_metrics && aligned;
        if (sched_req) begin
          cmd_wait_reg  <= 1'b1;
          cmd_valid_reg <= 1'b1;
          cmd_op_reg    <= cmd_op == OP_RELEASE ? `WP_SCMD_RELEASE : `WP_SCMD_RETRY;
        end
      end else if (complete) begin
        xfer_reg     <= 1'b0;
        error_reg    <= 1'b0;
        cmd_wait_reg <= 1'b0;
        cmd_done_reg <= 1'b0;
      end else if (cmd_wait_reg && sch_cmd_done) begin
        cmd_done_reg <= 1'b1;
        cmd_ok_reg   <= sch_cmd_ok;
      end
    end
  end

  // APB response
  wire answer_error = !xfer_reg || error_reg || (cmd_wait_reg && !cmd_ok_reg);

  assign s_apb_pready  = !rst_n || (access && ready_int);
  assign s_apb_pslverr = !rst_n || (access && ready_int && answer_error);
  assign s_apb_prdata  = metrics_sel_reg ? met_rd_data : rdata_reg;
  assign met_rd_addr   = addr[6:2];

  assign irq           = irq_reg && rst_n;
  assign hold_en       = hold_en_reg;
  assign dp_flush      = flush_reg;
  assign met_snap      = met_snap_reg;
  assign sch_cmd_valid = cmd_valid_reg;
  assign sch_cmd_op    = cmd_op_reg;

endmodule
