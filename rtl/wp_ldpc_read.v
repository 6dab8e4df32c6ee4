// LDPC layer read pipeline
`include "wp_defs.vh"

module wp_ldpc_read #(
    parameter integer LANES = `WP_Z,
    parameter integer WB_W = LANES * (`WP_APP_W + 1) + 27,
    parameter integer CM_W = LANES * 17,
    parameter integer SIGN_COPIES = 3,
    parameter integer MESSAGE_COPIES = 17
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  flush,
    input  wire                                  clear_messages,
    input  wire                                  s_valid,
    input  wire                                  s_sweep,
    input  wire [            `WP_EDGE_COL_W-1:0] s_col,
    input  wire [          `WP_EDGE_SHIFT_W-1:0] s_shift,
    input  wire [            `WP_EDGE_IDX_W-1:0] s_edge,
    input  wire [                           5:0] s_pos,
    input  wire [                           2:0] s_layer,
    input  wire                                  s_first,
    input  wire                                  s_last,
    input  wire                                  s_iter_last,
    input  wire [           LANES*`WP_APP_W-1:0] app_rdata,
    input  wire [               SIGN_COPIES-1:0] sign_wr_en,
    input  wire [SIGN_COPIES*`WP_EDGE_IDX_W-1:0] sign_wr_addr,
    input  wire [                     LANES-1:0] sign_wr_data,
    output wire                                  m_wb_valid,
    output wire                                  m_wb_valid_next,
    output wire [                      WB_W-1:0] m_wb_data,
    output wire                                  m_ho_valid,
    output wire                                  m_ho_valid_next,
    output wire [                           5:0] m_ho_last_pos,
    output wire                                  m_ho_iter_last,
    output wire [                      CM_W-1:0] m_ho_message,
    output wire                                  m_ho_parity_odd,
    output wire                                  m_sweep_valid,
    output wire [                     LANES-1:0] m_sweep_unsatisfied
);

  localparam integer APP_W = `WP_APP_W;
  localparam [APP_W-1:0] APP_HIGH = 9'h0FF;
  localparam [APP_W-1:0] APP_LOW = 9'h101;
  localparam signed [APP_W:0] DIFF_HIGH = 10'sd255;
  localparam signed [APP_W:0] DIFF_LOW = -10'sd255;
  localparam signed [APP_W-1:0] T_HIGH = 9'sd31;
  localparam signed [APP_W-1:0] T_LOW = -9'sd31;
  localparam integer MAG_W = 5;
  localparam [4:0] MAG_TOP = 5'd31;
  localparam integer POS_W = 6;
  localparam integer LAYER_W = 3;
  localparam integer COL_W = `WP_EDGE_COL_W;
  localparam integer SHIFT_W = `WP_EDGE_SHIFT_W;
  localparam integer IDX_W = `WP_EDGE_IDX_W;
  localparam integer MSG_W = MAG_W + 1;
  localparam integer WORD_W = LANES * APP_W;
  localparam integer CM_LANE_W = 2 * MAG_W + POS_W + 1;
  localparam integer STORE_LANE_W = 2 * MAG_W + POS_W;
  localparam integer STORE_W = LANES * STORE_LANE_W;
  localparam integer LAYERS = `WP_MB_MAX;

  // Check message fields per lane
  localparam integer CM_MIN1_LSB = 0;
  localparam integer CM_MIN2_LSB = MAG_W;
  localparam integer CM_IDX_LSB = 2 * MAG_W;
  localparam integer CM_SIGN_BIT = 2 * MAG_W + POS_W;

  // Write-back entry fields
  localparam integer WB_T_LSB = 0;
  localparam integer WB_HARD_LSB = WORD_W;
  localparam integer WB_COL_LSB = WB_HARD_LSB + LANES;
  localparam integer WB_SHIFT_LSB = WB_COL_LSB + COL_W;
  localparam integer WB_EDGE_LSB = WB_SHIFT_LSB + SHIFT_W;
  localparam integer WB_LAST_BIT = WB_EDGE_LSB + IDX_W;
  localparam integer WB_ITER_LAST_BIT = WB_LAST_BIT + 1;

  // Pipeline metadata fields
  localparam integer M_COL_LSB = 0;
  localparam integer M_SHIFT_LSB = M_COL_LSB + COL_W;
  localparam integer M_EDGE_LSB = M_SHIFT_LSB + SHIFT_W;
  localparam integer M_POS_LSB = M_EDGE_LSB + IDX_W;
  localparam integer M_LAYER_LSB = M_POS_LSB + POS_W;
  localparam integer M_FIRST_BIT = M_LAYER_LSB + LAYER_W;
  localparam integer M_LAST_BIT = M_FIRST_BIT + 1;
  localparam integer M_ITER_LAST_BIT = M_LAST_BIT + 1;
  localparam integer META_W = M_ITER_LAST_BIT + 1;

  // Stage valids and metadata
  reg  [       5:1] valid_reg;
  reg  [       5:1] sweep_reg;
  reg  [META_W-1:0] meta1_reg;
  reg  [META_W-1:0] meta2_reg;
  reg  [META_W-1:0] meta3_reg;
  reg  [META_W-1:0] meta4_reg;
  reg  [META_W-1:0] meta5_reg;
  wire [META_W-1:0] s_meta;

  wire [       5:1] valid_next;

  assign s_meta = {s_iter_last, s_last, s_first, s_layer, s_pos, s_edge, s_shift, s_col};
  assign valid_next = flush ? 5'd0 : {valid_reg[4:1], s_valid};

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 5'd0;
    end else begin
      valid_reg <= valid_next;
    end
  end

  always @(posedge clk) begin
    sweep_reg <= {sweep_reg[4:1], s_sweep};
    meta1_reg <= s_meta;
    meta2_reg <= meta1_reg;
    meta3_reg <= meta2_reg;
    meta4_reg <= meta3_reg;
    meta5_reg <= meta4_reg;
  end

  // Rotate the column into check-row order
  wire [WORD_W-1:0] q_word;

  wp_ldpc_rotate #(
      .LANES  (LANES),
      .LANE_W (APP_W),
      .SHIFT_W(SHIFT_W),
      .INVERSE(0)
  ) u_rotate (
      .clk    (clk),
      .s_shift(meta1_reg[M_SHIFT_LSB+:SHIFT_W]),
      .s_data (app_rdata),
      .m_data (q_word)
  );

  // Fetch edge signs and the layer's compressed messages
  wire                              sign_ren;
  wire [                 LANES-1:0] sign_rdata;
  wire                              message_ren;
  wire                              message_wen;
  reg  [               STORE_W-1:0] message_wdata;
  wire [               LAYER_W-1:0] message_raddr;
  wire [               LAYER_W-1:0] message_waddr;
  wire [               STORE_W-1:0] message_rdata;
  reg  [                LAYERS-1:0] message_valid_reg;
  reg                               layer_valid_reg;
  wire                              sign_ren_next;
  wire                              message_ren_next;
  wire                              message_wen_next;
  wire [           SIGN_COPIES-1:0] sign_ren_copies;
  wire [     SIGN_COPIES*IDX_W-1:0] sign_raddr_copies;
  wire [        MESSAGE_COPIES-1:0] message_ren_copies;
  wire [        MESSAGE_COPIES-1:0] message_wen_copies;
  wire [MESSAGE_COPIES*LAYER_W-1:0] message_raddr_copies;
  wire [MESSAGE_COPIES*LAYER_W-1:0] message_waddr_copies;

  assign sign_ren    = valid_reg[2] && !sweep_reg[2];
  assign message_ren = sign_ren && meta2_reg[M_FIRST_BIT];
  assign message_raddr = meta2_reg[M_LAYER_LSB+:LAYER_W];
  assign message_waddr = meta5_reg[M_LAYER_LSB+:LAYER_W];

  // Form the memory controls a cycle ahead
  assign sign_ren_next    = valid_next[2] && !sweep_reg[1];
  assign message_ren_next = sign_ren_next && meta1_reg[M_FIRST_BIT];
  assign message_wen_next = valid_next[5] && !sweep_reg[4] && meta4_reg[M_LAST_BIT];

  // Register one copy of the controls per group of macros. Each copy equals
  // the single control above, and is kept apart so that no net drives more
  // than one group of macro pins.
  genvar copy;
  for (copy = 0; copy < SIGN_COPIES; copy = copy + 1) begin : g_sign_copy
    (* keep *)reg             ren_reg;
    (* keep *)reg [IDX_W-1:0] raddr_reg;

    always @(posedge clk) begin
      if (!rst_n) ren_reg <= 1'b0;
      else ren_reg <= sign_ren_next;
      raddr_reg <= meta1_reg[M_EDGE_LSB+:IDX_W];
    end

    assign sign_ren_copies[copy]                = ren_reg;
    assign sign_raddr_copies[copy*IDX_W+:IDX_W] = raddr_reg;
  end

  for (copy = 0; copy < MESSAGE_COPIES; copy = copy + 1) begin : g_message_copy
    (* keep *)reg               ren_reg;
    (* keep *)reg               wen_reg;
    (* keep *)reg [LAYER_W-1:0] raddr_reg;
    (* keep *)reg [LAYER_W-1:0] waddr_reg;

    always @(posedge clk) begin
      if (!rst_n) begin
        ren_reg <= 1'b0;
        wen_reg <= 1'b0;
      end else begin
        ren_reg <= message_ren_next;
        wen_reg <= message_wen_next;
      end
      raddr_reg <= meta1_reg[M_LAYER_LSB+:LAYER_W];
      waddr_reg <= meta4_reg[M_LAYER_LSB+:LAYER_W];
    end

    assign message_ren_copies[copy]                    = ren_reg;
    assign message_wen_copies[copy]                    = wen_reg;
    assign message_raddr_copies[copy*LAYER_W+:LAYER_W] = raddr_reg;
    assign message_waddr_copies[copy*LAYER_W+:LAYER_W] = waddr_reg;
  end

  wp_ram_1r1w #(
      .DEPTH (`WP_EDGE_MAX),
      .WIDTH (LANES),
      .COPIES(SIGN_COPIES)
  ) u_signs (
      .clk  (clk),
      .wen  (sign_wr_en),
      .waddr(sign_wr_addr),
      .wdata(sign_wr_data),
      .ren  (sign_ren_copies),
      .raddr(sign_raddr_copies),
      .rdata(sign_rdata)
  );

  wp_ram_1r1w #(
      .DEPTH (LAYERS),
      .WIDTH (STORE_W),
      .COPIES(MESSAGE_COPIES)
  ) u_messages (
      .clk  (clk),
      .wen  (message_wen_copies),
      .waddr(message_waddr_copies),
      .wdata(message_wdata),
      .ren  (message_ren_copies),
      .raddr(message_raddr_copies),
      .rdata(message_rdata)
  );

  // Messages of a layer count as zero until its first write-back
  always @(posedge clk) begin
    if (!rst_n || clear_messages) begin
      message_valid_reg <= {LAYERS{1'b0}};
      layer_valid_reg   <= 1'b0;
    end else begin
      if (message_wen) message_valid_reg[message_waddr] <= 1'b1;
      if (message_ren) layer_valid_reg <= message_valid_reg[message_raddr];
    end
  end

  // Rebuild the old check message of each lane
  reg [LANES*MSG_W-1:0] old_message;
  reg [LANES*MSG_W-1:0] old_message_reg;
  reg [      MAG_W-1:0] old_min1;
  reg [      MAG_W-1:0] old_min2;
  reg [      POS_W-1:0] old_index;
  reg [      MSG_W-1:0] old_magnitude;

  always @* begin : old_lanes
    integer lane;
    old_message = {LANES * MSG_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      old_min1      = message_rdata[lane*STORE_LANE_W+CM_MIN1_LSB+:MAG_W];
      old_min2      = message_rdata[lane*STORE_LANE_W+CM_MIN2_LSB+:MAG_W];
      old_index     = message_rdata[lane*STORE_LANE_W+CM_IDX_LSB+:POS_W];
      old_magnitude = {1'b0, (old_index == meta3_reg[M_POS_LSB+:POS_W]) ? old_min2 : old_min1};
      if (layer_valid_reg) begin
        old_message[lane*MSG_W+:MSG_W] = sign_rdata[lane] ? -old_magnitude : old_magnitude;
      end
    end
  end

  always @(posedge clk) begin
    old_message_reg <= old_message;
  end

  // Subtract the old message and take the magnitude
  reg        [     WORD_W-1:0] t_word;
  reg        [      LANES-1:0] q_hard;
  reg        [      LANES-1:0] q_zero;
  reg        [      LANES-1:0] t_sign;
  reg        [LANES*MAG_W-1:0] magnitude;
  reg        [LANES*MAG_W-1:0] magnitude_reg;
  reg        [      LANES-1:0] t_sign_reg;
  reg        [      LANES-1:0] parity_reg;
  reg        [      LANES-1:0] zero_mark_reg;
  reg signed [      APP_W-1:0] sub_q;
  reg signed [      MSG_W-1:0] sub_old;
  reg signed [        APP_W:0] sub_difference;
  reg signed [      APP_W-1:0] sub_t;
  reg        [      MAG_W-1:0] sub_negated;

  always @* begin : sub_lanes
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      sub_q = q_word[lane*APP_W+:APP_W];
      sub_old = old_message_reg[lane*MSG_W+:MSG_W];
      sub_difference = {sub_q[APP_W-1], sub_q} - {{(APP_W + 1 - MSG_W) {sub_old[MSG_W-1]}}, sub_old};
      if (sub_difference > DIFF_HIGH) sub_t = APP_HIGH;
      else if (sub_difference < DIFF_LOW) sub_t = APP_LOW;
      else sub_t = sub_difference[APP_W-1:0];
      sub_negated = -sub_t[MAG_W-1:0];
      if (sub_t > T_HIGH || sub_t < T_LOW) magnitude[lane*MAG_W+:MAG_W] = MAG_TOP;
      else if (sub_t[APP_W-1]) magnitude[lane*MAG_W+:MAG_W] = sub_negated;
      else magnitude[lane*MAG_W+:MAG_W] = sub_t[MAG_W-1:0];
      t_word[lane*APP_W+:APP_W] = sub_t;
      q_hard[lane]              = sub_q[APP_W-1];
      q_zero[lane]              = (sub_q == {APP_W{1'b0}});
      t_sign[lane]              = sub_t[APP_W-1];
    end
  end

  always @(posedge clk) begin
    magnitude_reg <= magnitude;
    t_sign_reg    <= t_sign;
  end

  // Accumulate the row parity and mark rows that read a zero value. Only the syndrome pass
  // counts the mark. The stop rule looks for zero values at the write-back instead, because a
  // zero read in an iteration is usually given a value by the same iteration.
  wire [LANES-1:0] unsatisfied;

  always @(posedge clk) begin
    if (valid_reg[4]) begin
      parity_reg    <= meta4_reg[M_FIRST_BIT] ? q_hard : parity_reg ^ q_hard;
      zero_mark_reg <= meta4_reg[M_FIRST_BIT] ? q_zero : zero_mark_reg | q_zero;
    end
  end

  assign unsatisfied = parity_reg | zero_mark_reg;

  assign m_wb_valid = valid_reg[4] && !sweep_reg[4];
  assign m_wb_valid_next = valid_next[4] && !sweep_reg[3];
  assign m_wb_data[WB_T_LSB+:WORD_W] = t_word;
  assign m_wb_data[WB_HARD_LSB+:LANES] = q_hard;
  assign m_wb_data[WB_COL_LSB+:COL_W] = meta4_reg[M_COL_LSB+:COL_W];
  assign m_wb_data[WB_SHIFT_LSB+:SHIFT_W] = meta4_reg[M_SHIFT_LSB+:SHIFT_W];
  assign m_wb_data[WB_EDGE_LSB+:IDX_W] = meta4_reg[M_EDGE_LSB+:IDX_W];
  assign m_wb_data[WB_LAST_BIT] = meta4_reg[M_LAST_BIT];
  assign m_wb_data[WB_ITER_LAST_BIT] = meta4_reg[M_ITER_LAST_BIT];

  // Track the two smallest magnitudes, the first index and the sign product
  wire             cnu_enable;
  wire             cnu_first;
  wire [POS_W-1:0] cnu_pos;
  reg  [ CM_W-1:0] accumulator_reg;

  assign cnu_enable = valid_reg[5] && !sweep_reg[5];
  assign cnu_first  = meta5_reg[M_FIRST_BIT];
  assign cnu_pos    = meta5_reg[M_POS_LSB+:POS_W];

  reg [ CM_W-1:0] accumulator_next;
  reg [ CM_W-1:0] handover;
  reg [MAG_W-1:0] cnu_magnitude;
  reg [MAG_W-1:0] cnu_min1;
  reg [MAG_W-1:0] cnu_min2;
  reg [POS_W-1:0] cnu_index;
  reg             cnu_sign;
  reg             cnu_below_min1;
  reg             cnu_below_min2;
  /* verilator lint_off UNUSEDSIGNAL */
  // Drop the low bits of three times a magnitude to scale it by 3/4
  reg [MAG_W+1:0] cnu_triple1;
  reg [MAG_W+1:0] cnu_triple2;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin : cnu_lanes
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      cnu_magnitude  = magnitude_reg[lane*MAG_W+:MAG_W];
      cnu_min1       = accumulator_reg[lane*CM_LANE_W+CM_MIN1_LSB+:MAG_W];
      cnu_min2       = accumulator_reg[lane*CM_LANE_W+CM_MIN2_LSB+:MAG_W];
      cnu_index      = accumulator_reg[lane*CM_LANE_W+CM_IDX_LSB+:POS_W];
      cnu_sign       = accumulator_reg[lane*CM_LANE_W+CM_SIGN_BIT];
      cnu_below_min1 = cnu_magnitude < cnu_min1;
      cnu_below_min2 = cnu_magnitude < cnu_min2;
      if (cnu_first) begin
        cnu_min1  = cnu_magnitude;
        cnu_min2  = MAG_TOP;
        cnu_index = cnu_pos;
        cnu_sign  = t_sign_reg[lane];
      end else begin
        cnu_min2  = cnu_below_min1 ? cnu_min1 : cnu_below_min2 ? cnu_magnitude : cnu_min2;
        cnu_min1  = cnu_below_min1 ? cnu_magnitude : cnu_min1;
        cnu_index = cnu_below_min1 ? cnu_pos : cnu_index;
        cnu_sign  = cnu_sign ^ t_sign_reg[lane];
      end
      accumulator_next[lane*CM_LANE_W+CM_MIN1_LSB+:MAG_W] = cnu_min1;
      accumulator_next[lane*CM_LANE_W+CM_MIN2_LSB+:MAG_W] = cnu_min2;
      accumulator_next[lane*CM_LANE_W+CM_IDX_LSB+:POS_W] = cnu_index;
      accumulator_next[lane*CM_LANE_W+CM_SIGN_BIT] = cnu_sign;

      // Normalize once here, so that both halves read scaled magnitudes
      cnu_triple1 = {2'b00, cnu_min1} + {1'b0, cnu_min1, 1'b0};
      cnu_triple2 = {2'b00, cnu_min2} + {1'b0, cnu_min2, 1'b0};
      handover[lane*CM_LANE_W+CM_MIN1_LSB+:MAG_W] = cnu_triple1[MAG_W+1:2];
      handover[lane*CM_LANE_W+CM_MIN2_LSB+:MAG_W] = cnu_triple2[MAG_W+1:2];
      handover[lane*CM_LANE_W+CM_IDX_LSB+:POS_W] = cnu_index;
      handover[lane*CM_LANE_W+CM_SIGN_BIT] = cnu_sign;

      // Store magnitudes and index only, because each edge keeps its own sign
      message_wdata[lane*STORE_LANE_W+:STORE_LANE_W] = handover[lane*CM_LANE_W+:STORE_LANE_W];
    end
  end

  always @(posedge clk) begin
    if (cnu_enable) accumulator_reg <= accumulator_next;
  end

  // Hand the finished layer to the write-back side
  assign m_ho_valid          = cnu_enable && meta5_reg[M_LAST_BIT];
  assign m_ho_valid_next     = message_wen_next;
  assign m_ho_last_pos       = cnu_pos;
  assign m_ho_iter_last      = meta5_reg[M_ITER_LAST_BIT];
  assign m_ho_message        = handover;
  assign m_ho_parity_odd     = |parity_reg;
  assign message_wen         = m_ho_valid;

  assign m_sweep_valid       = valid_reg[5] && sweep_reg[5] && meta5_reg[M_LAST_BIT];
  assign m_sweep_unsatisfied = unsatisfied;

endmodule
