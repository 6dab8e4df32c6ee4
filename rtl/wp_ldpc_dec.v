// LDPC decoder
`include "wp_defs.vh"

module wp_ldpc_dec (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      dp_flush,
    input  wire                      tbl_wr_valid,
    input  wire [    `WP_TSEL_W-1:0] tbl_wr_sel,
    input  wire                      tbl_wr_bank,
    input  wire [   `WP_TADDR_W-1:0] tbl_wr_addr,
    input  wire [              31:0] tbl_wr_data,
    input  wire                      dec_start_valid,
    output wire                      dec_start_ready,
    input  wire [    `WP_SLOT_W-1:0] dec_slot,
    input  wire [   `WP_STORE_W-1:0] dec_store,
    /* verilator lint_off UNUSEDSIGNAL */
    // The binding record carries fields for the other units
    input  wire [    `WP_BIND_W-1:0] dec_bind,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      dec_stop,
    output wire                      dec_done_valid,
    output wire                      dec_done_conv,
    output wire [  `WP_TU_LOC_W-1:0] dec_done_iters,
    output wire [`WP_TU_UNSAT_W-1:0] dec_done_unsat,
    output wire [              15:0] dec_done_stalls,
    output wire [              15:0] dec_iter_cycles,
    output wire                      dld_valid,
    input  wire                      dld_ready,
    output wire [    `WP_SLOT_W-1:0] dld_slot,
    output wire [     `WP_BLK_W-1:0] dld_block,
    input  wire                      dld_rsp_valid,
    input  wire [ `WP_BLK_LLR_W-1:0] dld_rsp_data,
    output wire                      dext_valid,
    input  wire                      dext_ready,
    output wire [    `WP_SLOT_W-1:0] dext_slot,
    output wire [     `WP_BLK_W-1:0] dext_block,
    output wire [ `WP_BLK_LLR_W-1:0] dext_data,
    output wire                      ddec_valid,
    input  wire                      ddec_ready,
    output wire [   `WP_STORE_W-1:0] ddec_store,
    output wire [     `WP_BLK_W-1:0] ddec_block,
    output wire [         `WP_Z-1:0] ddec_data
);

  localparam integer LANES = `WP_Z;
  localparam integer APP_W = `WP_APP_W;
  localparam integer LLR_W = `WP_LLR_W;
  localparam integer WORD_W = LANES * APP_W;
  localparam integer COLS = `WP_NB_MAX;
  localparam integer COL_W = `WP_EDGE_COL_W;
  localparam integer SHIFT_W = `WP_EDGE_SHIFT_W;
  localparam integer IDX_W = `WP_EDGE_IDX_W;
  localparam integer NB_W = `WP_NB_W;
  localparam integer MB_W = `WP_MB_W;
  localparam integer PPER_W = `WP_B_PPER_W;
  localparam integer CODED_W = `WP_B_CODED_W;
  localparam integer LBUD_W = `WP_B_LBUD_W;
  localparam integer ITER_W = `WP_TU_LOC_W;
  localparam integer UNSAT_W = `WP_TU_UNSAT_W;
  localparam integer POS_W = 6;
  localparam integer LAYER_W = 3;
  localparam integer WB_DEPTH = 64;
  localparam integer WB_USED_W = 7;
  localparam integer WB_W = LANES * (APP_W + 1) + 27;
  localparam integer CM_W = LANES * 17;
  localparam integer CREDITS = 6;
  localparam integer CREDIT_W = 3;
  localparam [CREDIT_W-1:0] CREDITS_LESS_ONE = 3'd5;
  localparam integer COUNT_W = 16;
  localparam [APP_W-1:0] APP_PAD = 9'h0FF;

  // Memory control copies, one per group of up to eight macro columns
  localparam integer APP_COPIES = 7;
  localparam integer SIGN_COPIES = 3;
  localparam integer MESSAGE_COPIES = 17;
  localparam integer BUFFER_COPIES = 8;

  // Decode states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOAD = 3'd1;
  localparam [2:0] ST_ITER = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_SWEEP = 3'd4;
  localparam [2:0] ST_FINAL = 3'd5;

  reg  [2:0] state_reg;
  reg  [2:0] state_next;
  wire       start;
  wire       st_load;
  wire       st_iter;
  wire       st_drain;
  wire       st_sweep;
  wire       st_final;

  assign start           = dec_start_valid && dec_start_ready;
  assign dec_start_ready = rst_n && (state_reg == ST_IDLE);
  assign st_load         = (state_reg == ST_LOAD);
  assign st_iter         = (state_reg == ST_ITER);
  assign st_drain        = (state_reg == ST_DRAIN);
  assign st_sweep        = (state_reg == ST_SWEEP);
  assign st_final        = (state_reg == ST_FINAL);

  // Sector binding
  reg [ `WP_SLOT_W-1:0] slot_reg;
  reg [`WP_STORE_W-1:0] store_reg;
  reg                   bank_reg;
  reg [       NB_W-1:0] blocks_reg;
  reg [       MB_W-1:0] layers_reg;
  reg [     PPER_W-1:0] period_reg;
  reg [    CODED_W-1:0] coded_reg;
  reg [     LBUD_W-1:0] budget_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_reg   <= {`WP_SLOT_W{1'b0}};
      store_reg  <= {`WP_STORE_W{1'b0}};
      bank_reg   <= 1'b0;
      blocks_reg <= {NB_W{1'b0}};
      layers_reg <= {MB_W{1'b0}};
      period_reg <= {PPER_W{1'b0}};
      coded_reg  <= {CODED_W{1'b0}};
      budget_reg <= {LBUD_W{1'b0}};
    end else if (start) begin
      slot_reg   <= dec_slot;
      store_reg  <= dec_store;
      bank_reg   <= dec_bind[`WP_B_EBANK_BIT];
      blocks_reg <= dec_bind[`WP_B_NB_LSB+:NB_W];
      layers_reg <= dec_bind[`WP_B_MB_LSB+:MB_W];
      period_reg <= dec_bind[`WP_B_PPER_LSB+:PPER_W];
      coded_reg  <= dec_bind[`WP_B_CODED_LSB+:CODED_W];
      budget_reg <= dec_bind[`WP_B_LBUD_LSB+:LBUD_W];
    end
  end

  // Edge list
  wire               edges_restart;
  wire               edges_halt;
  wire               head_valid;
  wire [  COL_W-1:0] head_col;
  wire [SHIFT_W-1:0] head_shift;
  wire [  IDX_W-1:0] head_edge;
  wire [  POS_W-1:0] head_pos;
  wire [LAYER_W-1:0] head_layer;
  wire               head_first;
  wire               head_last;
  wire               head_iter_last;
  wire               head_error;
  wire [  COL_W-1:0] head_col_next;
  wire               issue;

  wp_ldpc_edges u_edges (
      .clk           (clk),
      .rst_n         (rst_n),
      .tbl_wr_valid  (tbl_wr_valid),
      .tbl_wr_sel    (tbl_wr_sel),
      .tbl_wr_bank   (tbl_wr_bank),
      .tbl_wr_addr   (tbl_wr_addr),
      .tbl_wr_data   (tbl_wr_data),
      .restart       (edges_restart),
      .halt          (edges_halt),
      .bank          (start ? dec_bind[`WP_B_EBANK_BIT] : bank_reg),
      .layers        (start ? dec_bind[`WP_B_MB_LSB+:MB_W] : layers_reg),
      .blocks        (blocks_reg),
      .head_valid    (head_valid),
      .head_col      (head_col),
      .head_shift    (head_shift),
      .head_edge     (head_edge),
      .head_pos      (head_pos),
      .head_layer    (head_layer),
      .head_first    (head_first),
      .head_last     (head_last),
      .head_iter_last(head_iter_last),
      .head_error    (head_error),
      .next_col      (head_col_next),
      .head_pop      (issue)
  );

  // Media block layout of the load and final passes
  wire             layout_restart;
  wire [COL_W-1:0] layout_col;
  wire [COL_W-1:0] layout_col_next;
  wire [      8:0] layout_pad_from;
  wire             layout_parity_block;
  wire [      2:0] layout_parity_index;

  wp_ldpc_layout u_layout (
      .clk          (clk),
      .rst_n        (rst_n),
      .restart      (layout_restart),
      .advance      (dld_rsp_valid),
      .blocks       (blocks_reg),
      .parity_blocks(layers_reg),
      .parity_period(period_reg),
      .coded_bits   (start ? dec_bind[`WP_B_CODED_LSB+:CODED_W] : coded_reg),
      .column       (layout_col),
      .next_column  (layout_col_next),
      .pad_from     (layout_pad_from),
      .parity_block (layout_parity_block),
      .parity_index (layout_parity_index)
  );

  // Block requests and responses
  reg  [         NB_W-1:0] request_reg;
  reg  [         NB_W-1:0] response_reg;
  reg  [     CREDIT_W-1:0] credit_reg;
  reg                      capture_valid_reg;
  reg  [`WP_BLK_LLR_W-1:0] capture_data_reg;
  reg  [        COL_W-1:0] capture_col_reg;
  reg  [              8:0] capture_pad_reg;
  reg                      capture_parity_reg;
  reg  [              2:0] capture_parity_index_reg;
  reg  [    `WP_BLK_W-1:0] capture_block_reg;
  wire                     request_accept;
  wire                     final_delivered;
  wire                     passes_restart;

  assign dld_valid = (st_load || (st_final && (credit_reg != {CREDIT_W{1'b0}}))) &&
      (request_reg < blocks_reg);
  assign dld_slot = slot_reg;
  assign dld_block = request_reg;
  assign request_accept = dld_valid && dld_ready;

  // An answer in the flush cycle is dropped here. The buffer sends none after that cycle for
  // the loads taken up to it, so a decode started in the next cycle counts only its own.
  always @(posedge clk) begin
    if (!rst_n || dp_flush || passes_restart) begin
      request_reg       <= {NB_W{1'b0}};
      response_reg      <= {NB_W{1'b0}};
      credit_reg        <= CREDITS[CREDIT_W-1:0];
      capture_valid_reg <= 1'b0;
    end else begin
      if (request_accept) request_reg <= request_reg + 1'b1;
      if (dld_rsp_valid) response_reg <= response_reg + 1'b1;
      credit_reg <= credit_reg - {{(CREDIT_W - 1) {1'b0}}, request_accept && st_final} +
          {{(CREDIT_W - 1) {1'b0}}, final_delivered};
      capture_valid_reg <= dld_rsp_valid;
    end
  end

  // Negate the parity lanes that the pattern inverted on the media. The
  // detector LLRs stay within -31..+31, so the negation is exact.
  wire    [        LANES-1:0] response_mask;
  reg     [`WP_BLK_LLR_W-1:0] response_input;
  reg     [        LLR_W-1:0] response_llr;
  integer                     response_lane;

  wp_ldpc_mask #(
      .LANES(LANES)
  ) u_load_mask (
      .parity(layout_parity_block),
      .index (layout_parity_index),
      .mask  (response_mask)
  );

  always @* begin
    for (response_lane = 0; response_lane < LANES; response_lane = response_lane + 1) begin
      response_llr = dld_rsp_data[response_lane*LLR_W+:LLR_W];
      response_input[response_lane*LLR_W+:LLR_W] = response_mask[response_lane] ?
          -response_llr : response_llr;
    end
  end

  always @(posedge clk) begin
    if (dld_rsp_valid) begin
      capture_data_reg         <= response_input;
      capture_col_reg          <= layout_col;
      capture_pad_reg          <= layout_pad_from;
      capture_parity_reg       <= layout_parity_block;
      capture_parity_index_reg <= layout_parity_index;
      capture_block_reg        <= response_reg;
    end
  end

  // Sign-extend the LLRs and load pad bits as certain zeros
  reg     [WORD_W-1:0] load_word;
  reg     [ LLR_W-1:0] load_llr;
  integer              lane;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      load_llr = capture_data_reg[lane*LLR_W+:LLR_W];
      if (lane >= capture_pad_reg) load_word[lane*APP_W+:APP_W] = APP_PAD;
      else load_word[lane*APP_W+:APP_W] = {{(APP_W - LLR_W) {load_llr[LLR_W-1]}}, load_llr};
    end
  end

  // Layer pipeline
  wire                         read_flush;
  wire                         write_clear;
  /* verilator lint_off UNUSEDSIGNAL */
  // The APP controls in one copy, as the bound checker sees them
  wire                         app_ren;
  wire [            COL_W-1:0] app_raddr;
  wire                         app_wen;
  wire [            COL_W-1:0] app_waddr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           WORD_W-1:0] app_rdata;
  wire [           WORD_W-1:0] app_wdata;
  wire                         wb_valid;
  wire [             WB_W-1:0] wb_data;
  wire                         wb_pop;
  wire                         ho_valid;
  wire [            POS_W-1:0] ho_last_pos;
  wire                         ho_iter_last;
  wire [             CM_W-1:0] ho_message;
  wire                         ho_parity_odd;
  wire                         sweep_valid;
  wire [            LANES-1:0] sweep_unsatisfied;
  wire [      SIGN_COPIES-1:0] sign_wr_en;
  wire [SIGN_COPIES*IDX_W-1:0] sign_wr_addr;
  wire [            LANES-1:0] sign_wr_data;
  wire                         write_en;
  wire [            COL_W-1:0] write_col;
  wire [           WORD_W-1:0] write_data;
  wire                         write_en_next;
  wire [            COL_W-1:0] write_col_next;
  wire                         wb_valid_next;
  wire                         ho_valid_next;
  wire                         event_valid;
  wire                         event_last;
  wire                         event_iter_last;
  wire                         event_unsettled;
  wire                         write_busy;

  wp_ldpc_read #(
      .LANES         (LANES),
      .WB_W          (WB_W),
      .CM_W          (CM_W),
      .SIGN_COPIES   (SIGN_COPIES),
      .MESSAGE_COPIES(MESSAGE_COPIES)
  ) u_read (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (read_flush),
      .clear_messages     (start),
      .s_valid            (issue),
      .s_sweep            (st_sweep),
      .s_col              (head_col),
      .s_shift            (head_shift),
      .s_edge             (head_edge),
      .s_pos              (head_pos),
      .s_layer            (head_layer),
      .s_first            (head_first),
      .s_last             (head_last),
      .s_iter_last        (head_iter_last),
      .app_rdata          (app_rdata),
      .sign_wr_en         (sign_wr_en),
      .sign_wr_addr       (sign_wr_addr),
      .sign_wr_data       (sign_wr_data),
      .m_wb_valid         (wb_valid),
      .m_wb_valid_next    (wb_valid_next),
      .m_wb_data          (wb_data),
      .m_ho_valid         (ho_valid),
      .m_ho_valid_next    (ho_valid_next),
      .m_ho_last_pos      (ho_last_pos),
      .m_ho_iter_last     (ho_iter_last),
      .m_ho_message       (ho_message),
      .m_ho_parity_odd    (ho_parity_odd),
      .m_sweep_valid      (sweep_valid),
      .m_sweep_unsatisfied(sweep_unsatisfied)
  );

  wp_ldpc_write #(
      .LANES        (LANES),
      .WB_W         (WB_W),
      .CM_W         (CM_W),
      .DEPTH        (WB_DEPTH),
      .SIGN_COPIES  (SIGN_COPIES),
      .BUFFER_COPIES(BUFFER_COPIES)
  ) u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (write_clear),
      .s_wb_valid      (wb_valid),
      .s_wb_valid_next (wb_valid_next),
      .s_wb_data       (wb_data),
      .s_ho_valid      (ho_valid),
      .s_ho_valid_next (ho_valid_next),
      .s_ho_last_pos   (ho_last_pos),
      .s_ho_message    (ho_message),
      .wb_pop          (wb_pop),
      .sign_wr_en      (sign_wr_en),
      .sign_wr_addr    (sign_wr_addr),
      .sign_wr_data    (sign_wr_data),
      .app_wr_en       (write_en),
      .app_wr_addr     (write_col),
      .app_wr_data     (write_data),
      .app_wr_en_next  (write_en_next),
      .app_wr_addr_next(write_col_next),
      .event_valid     (event_valid),
      .event_last      (event_last),
      .event_iter_last (event_iter_last),
      .event_unsettled (event_unsettled),
      .busy            (write_busy)
  );

  // APP memory
  assign app_ren   = issue || (st_final && dld_rsp_valid);
  assign app_raddr = st_final ? layout_col : head_col;
  assign app_wen   = (st_load && capture_valid_reg) || write_en;
  assign app_waddr = st_load ? capture_col_reg : write_col;
  assign app_wdata = st_load ? load_word : write_data;

  // Form the APP controls a cycle ahead. The read enable cannot wait for the
  // issue decision, so it covers every cycle of the states that read and the
  // read data is used only where a read was issued.
  wire                        load_next;
  wire                        read_window_next;
  wire                        capture_valid_next;
  wire [           COL_W-1:0] capture_col_next;
  wire [           COL_W-1:0] app_raddr_next;
  wire                        app_wen_next;
  wire [           COL_W-1:0] app_waddr_next;
  wire [      APP_COPIES-1:0] app_ren_copies;
  wire [      APP_COPIES-1:0] app_wen_copies;
  wire [APP_COPIES*COL_W-1:0] app_raddr_copies;
  wire [APP_COPIES*COL_W-1:0] app_waddr_copies;

  assign load_next = (state_next == ST_LOAD);
  assign read_window_next = (state_next == ST_ITER) || (state_next == ST_SWEEP) ||
      (state_next == ST_FINAL);
  assign capture_valid_next = dld_rsp_valid && !dp_flush && !passes_restart;
  assign capture_col_next = dld_rsp_valid ? layout_col : capture_col_reg;
  assign app_raddr_next = (state_next == ST_FINAL) ? layout_col_next : head_col_next;
  assign app_wen_next = (load_next && capture_valid_next) || write_en_next;
  assign app_waddr_next = load_next ? capture_col_next : write_col_next;

  genvar copy;
  for (copy = 0; copy < APP_COPIES; copy = copy + 1) begin : g_app_copy
    (* keep *)reg             ren_reg;
    (* keep *)reg             wen_reg;
    (* keep *)reg [COL_W-1:0] raddr_reg;
    (* keep *)reg [COL_W-1:0] waddr_reg;

    always @(posedge clk) begin
      if (!rst_n) begin
        ren_reg <= 1'b0;
        wen_reg <= 1'b0;
      end else begin
        ren_reg <= read_window_next;
        wen_reg <= app_wen_next;
      end
      raddr_reg <= app_raddr_next;
      waddr_reg <= app_waddr_next;
    end

    assign app_ren_copies[copy]                = ren_reg;
    assign app_wen_copies[copy]                = wen_reg;
    assign app_raddr_copies[copy*COL_W+:COL_W] = raddr_reg;
    assign app_waddr_copies[copy*COL_W+:COL_W] = waddr_reg;
  end

  wp_ram_1r1w #(
      .DEPTH (COLS),
      .WIDTH (WORD_W),
      .COPIES(APP_COPIES)
  ) u_app (
      .clk  (clk),
      .wen  (app_wen_copies),
      .waddr(app_waddr_copies),
      .wdata(app_wdata),
      .ren  (app_ren_copies),
      .raddr(app_raddr_copies),
      .rdata(app_rdata)
  );

  // Layer interlock
  reg  [     COLS-1:0] pending_reg;
  reg  [     ITER_W:0] issue_iter_reg;
  reg  [   ITER_W-1:0] iters_reg;
  reg  [    POS_W-1:0] hold_reg;
  reg  [WB_USED_W-1:0] wb_used_reg;
  wire                 issue_iter;
  wire                 issue_sweep;
  wire                 head_pending;
  wire                 hold_layer_end;
  wire                 hold_iteration;
  wire                 decision_near;
  wire                 buffer_full;
  wire [     COLS-1:0] pending_set;
  wire [     COLS-1:0] pending_clear;
  reg                  sweep_issued_reg;

  assign head_pending = pending_reg[head_col];
  assign hold_layer_end = head_last && (hold_reg != {POS_W{1'b0}});
  // Read the next iteration's first layer early, but hand none of it over before the stop decision
  assign hold_iteration = head_last && (head_layer == {LAYER_W{1'b0}}) &&
      (issue_iter_reg != {1'b0, iters_reg}) && !decision_near;
  assign buffer_full = (wb_used_reg == WB_DEPTH[WB_USED_W-1:0]);

  assign issue_iter     = st_iter && head_valid && !head_error && !head_pending &&
      !hold_layer_end && !hold_iteration && !buffer_full;
  assign issue_sweep = st_sweep && head_valid && !head_error && !sweep_issued_reg;
  assign issue = issue_iter || issue_sweep;

  assign pending_set = issue_iter ? ({{(COLS - 1) {1'b0}}, 1'b1} << head_col) : {COLS{1'b0}};
  assign pending_clear = write_en ? ({{(COLS - 1) {1'b0}}, 1'b1} << write_col) : {COLS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || dp_flush || write_clear) begin
      pending_reg <= {COLS{1'b0}};
      wb_used_reg <= {WB_USED_W{1'b0}};
    end else begin
      pending_reg <= (pending_reg | pending_set) & ~pending_clear;
      wb_used_reg <= wb_used_reg + {{(WB_USED_W - 1) {1'b0}}, issue_iter} -
          {{(WB_USED_W - 1) {1'b0}}, wb_pop};
    end
  end

  // Give the write-back side a whole layer before the next layer ends
  always @(posedge clk) begin
    if (!rst_n || start) begin
      hold_reg <= {POS_W{1'b0}};
    end else if (issue_iter && head_last) begin
      hold_reg <= head_pos;
    end else if (hold_reg != {POS_W{1'b0}}) begin
      hold_reg <= hold_reg - 1'b1;
    end
  end

  // Stop rule
  reg               stop_seen_reg;
  reg               parity_fail_reg;
  reg               unsettled_reg;
  reg               converged_reg;
  wire              decide;
  wire              rule_converged;
  wire [ITER_W-1:0] iters_next;
  wire              stop_now;
  wire              drain_done;
  wire              sweep_done;
  wire              final_done;

  assign decide         = st_iter && event_valid && event_last && event_iter_last;
  assign rule_converged = !parity_fail_reg && !unsettled_reg && !event_unsettled;
  assign iters_next     = iters_reg + 1'b1;
  assign stop_now       = rule_converged || (iters_next == budget_reg) || stop_seen_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      issue_iter_reg  <= {(ITER_W + 1) {1'b0}};
      iters_reg       <= {ITER_W{1'b0}};
      stop_seen_reg   <= 1'b0;
      parity_fail_reg <= 1'b0;
      unsettled_reg   <= 1'b0;
      converged_reg   <= 1'b0;
    end else begin
      if (issue_iter && head_iter_last) issue_iter_reg <= issue_iter_reg + 1'b1;
      if (dec_stop && !dec_start_ready) stop_seen_reg <= 1'b1;
      if (decide) begin
        iters_reg       <= iters_next;
        parity_fail_reg <= 1'b0;
        unsettled_reg   <= 1'b0;
        converged_reg   <= rule_converged;
      end else begin
        if (st_iter && ho_valid && ho_parity_odd) parity_fail_reg <= 1'b1;
        if (st_iter && event_valid && event_unsettled) unsettled_reg <= 1'b1;
      end
    end
  end

  // Count down to the stop decision from the handover of the iteration's last layer
  reg [POS_W-1:0] decision_count_reg;
  reg             decision_armed_reg;

  always @(posedge clk) begin
    if (!rst_n || start || decide) begin
      decision_armed_reg <= 1'b0;
      decision_count_reg <= {POS_W{1'b0}};
    end else if (st_iter && ho_valid && ho_iter_last) begin
      decision_armed_reg <= 1'b1;
      decision_count_reg <= ho_last_pos;
    end else if (decision_count_reg != {POS_W{1'b0}}) begin
      decision_count_reg <= decision_count_reg - 1'b1;
    end
  end

  // The decision comes three cycles after the last write-back read and the handover five
  // cycles after issue, so a stop can still drop an edge issued one cycle before that read.
  assign decision_near = decision_armed_reg && (decision_count_reg <= 6'd2);

  // Columns named by the edges issued in the decode. Every decode that ends
  // without a list error issues each edge of its layers before the final pass.
  reg  [COLS-1:0] covered_reg;
  wire [COLS-1:0] covered_set;

  assign covered_set = issue ? ({{(COLS - 1) {1'b0}}, 1'b1} << head_col) : {COLS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || start) covered_reg <= {COLS{1'b0}};
    else covered_reg <= covered_reg | covered_set;
  end

  // Syndrome sweep after a decode that did not stop on the rule
  wire               count_valid;
  wire [        8:0] count_value;
  reg  [UNSAT_W-1:0] unsat_reg;
  reg  [   MB_W-1:0] sweep_layers_reg;
  wire               final_zero_valid;
  wire               final_zero_found;
  reg                final_covered_reg;
  wire               uncovered_zero;

  wp_ldpc_popcount u_popcount (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (sweep_valid),
      .s_unsatisfied(sweep_unsatisfied),
      .m_valid      (count_valid),
      .m_count      (count_value)
  );

  always @(posedge clk) begin
    if (!rst_n || start) begin
      unsat_reg        <= {UNSAT_W{1'b0}};
      sweep_layers_reg <= {MB_W{1'b0}};
      sweep_issued_reg <= 1'b0;
    end else begin
      if (issue_sweep && head_iter_last) sweep_issued_reg <= 1'b1;
      if (st_sweep && count_valid) begin
        unsat_reg        <= unsat_reg + {{(UNSAT_W - 9) {1'b0}}, count_value};
        sweep_layers_reg <= sweep_layers_reg + 1'b1;
      end
      if (uncovered_zero) unsat_reg <= unsat_reg + 1'b1;
    end
  end

  // Look up the coverage of the captured block beside its zero flags
  always @(posedge clk) begin
    if (capture_valid_reg) final_covered_reg <= covered_reg[capture_col_reg];
  end

  // Count a final-pass block with a zero value in a column outside every check row
  assign uncovered_zero = final_zero_valid && final_zero_found && !final_covered_reg;

  // Edge-list error ends the decode at once and reloads the input for the final pass
  reg  list_error_reg;
  wire list_error;
  wire reload_done;

  assign list_error  = (st_iter || st_sweep) && head_valid && head_error;
  assign reload_done = st_load && list_error_reg && (response_reg == blocks_reg);

  always @(posedge clk) begin
    if (!rst_n || start) list_error_reg <= 1'b0;
    else if (list_error) list_error_reg <= 1'b1;
  end

  // State sequence
  assign drain_done = st_drain && !write_busy;
  assign sweep_done = st_sweep && count_valid && (sweep_layers_reg == layers_reg - 1'b1);
  assign final_done = st_final && final_delivered &&
      ({1'b0, response_reg} == {1'b0, blocks_reg}) && (request_reg == blocks_reg) &&
      (credit_reg == CREDITS_LESS_ONE);

  always @* begin
    state_next = state_reg;
    if (!rst_n || dp_flush) begin
      state_next = ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE:  if (start) state_next = ST_LOAD;
        ST_LOAD: begin
          if (response_reg == blocks_reg) begin
            if (list_error_reg) state_next = ST_FINAL;
            else if (budget_reg == {LBUD_W{1'b0}}) state_next = ST_SWEEP;
            else state_next = ST_ITER;
          end
        end
        ST_ITER: begin
          if (list_error) state_next = ST_LOAD;
          else if (decide && stop_now) state_next = ST_DRAIN;
        end
        ST_DRAIN: if (drain_done) state_next = converged_reg ? ST_FINAL : ST_SWEEP;
        ST_SWEEP: begin
          if (list_error) state_next = ST_LOAD;
          else if (sweep_done) state_next = ST_FINAL;
        end
        ST_FINAL: if (final_done) state_next = ST_IDLE;
        default:  state_next = ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) state_reg <= ST_IDLE;
    else state_reg <= state_next;
  end

  assign read_flush = dp_flush || (decide && stop_now) || list_error;
  assign write_clear = dp_flush || start || drain_done || list_error;
  assign edges_restart = start || (drain_done && !converged_reg);
  assign edges_halt = dp_flush || (decide && stop_now) || sweep_done || list_error;
  assign passes_restart = start || (drain_done && converged_reg) || sweep_done || list_error ||
      reload_done;
  assign layout_restart = passes_restart;

  // Final pass
  wp_ldpc_final #(
      .LANES(LANES),
      .DEPTH(CREDITS)
  ) u_final (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (dp_flush || start),
      .s_valid       (st_final && capture_valid_reg),
      .s_block       (capture_block_reg),
      .s_pad_from    (capture_pad_reg),
      .s_parity      (capture_parity_reg),
      .s_parity_index(capture_parity_index_reg),
      .s_llr         (capture_data_reg),
      .s_app         (app_rdata),
      .m_ext_valid   (dext_valid),
      .m_ext_ready   (dext_ready),
      .m_ext_block   (dext_block),
      .m_ext_data    (dext_data),
      .m_dec_valid   (ddec_valid),
      .m_dec_ready   (ddec_ready),
      .m_dec_block   (ddec_block),
      .m_dec_data    (ddec_data),
      .delivered     (final_delivered),
      .zero_valid    (final_zero_valid),
      .zero_found    (final_zero_found)
  );

  assign dext_slot  = slot_reg;
  assign ddec_store = store_reg;

  // Counters and report
  reg [COUNT_W-1:0] stall_reg;
  reg [COUNT_W-1:0] iter_count_reg;
  reg [COUNT_W-1:0] iter_cycles_reg;
  reg               done_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      stall_reg      <= {COUNT_W{1'b0}};
      iter_count_reg <= {COUNT_W{1'b0}};
    end else if (st_iter) begin
      if (head_valid && !issue_iter && (stall_reg != {COUNT_W{1'b1}})) begin
        stall_reg <= stall_reg + 1'b1;
      end
      if (decide) begin
        iter_count_reg <= {COUNT_W{1'b0}};
      end else if (iter_count_reg != {COUNT_W{1'b1}}) begin
        iter_count_reg <= iter_count_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      iter_cycles_reg <= {COUNT_W{1'b0}};
      done_reg        <= 1'b0;
    end else begin
      if (decide) iter_cycles_reg <= iter_count_reg + 1'b1;
      done_reg <= final_done && !dp_flush;
    end
  end

  assign dec_done_valid  = done_reg;
  assign dec_done_conv   = !list_error_reg && (unsat_reg == {UNSAT_W{1'b0}});
  assign dec_done_iters  = iters_reg;
  assign dec_done_unsat  = list_error_reg ? {UNSAT_W{1'b1}} : unsat_reg;
  assign dec_done_stalls = stall_reg;
  assign dec_iter_cycles = iter_cycles_reg;

endmodule
