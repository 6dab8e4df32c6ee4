// LDPC layer write-back pipeline
`include "wp_defs.vh"

module wp_ldpc_write #(
    parameter integer LANES = `WP_Z,
    parameter integer WB_W = LANES * (`WP_APP_W + 1) + 27,
    parameter integer CM_W = LANES * 17,
    parameter integer DEPTH = 64,
    parameter integer SIGN_COPIES = 3,
    parameter integer BUFFER_COPIES = 8
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  clear,
    input  wire                                  s_wb_valid,
    input  wire                                  s_wb_valid_next,
    input  wire [                      WB_W-1:0] s_wb_data,
    input  wire                                  s_ho_valid,
    input  wire                                  s_ho_valid_next,
    input  wire [                           5:0] s_ho_last_pos,
    input  wire [                      CM_W-1:0] s_ho_message,
    output wire                                  wb_pop,
    output wire [               SIGN_COPIES-1:0] sign_wr_en,
    output wire [SIGN_COPIES*`WP_EDGE_IDX_W-1:0] sign_wr_addr,
    output wire [                     LANES-1:0] sign_wr_data,
    output wire                                  app_wr_en,
    output wire [            `WP_EDGE_COL_W-1:0] app_wr_addr,
    output wire [           LANES*`WP_APP_W-1:0] app_wr_data,
    output wire                                  app_wr_en_next,
    output wire [            `WP_EDGE_COL_W-1:0] app_wr_addr_next,
    output wire                                  event_valid,
    output wire                                  event_last,
    output wire                                  event_iter_last,
    output wire                                  event_unsettled,
    output wire                                  busy
);

  localparam integer APP_W = `WP_APP_W;
  localparam [APP_W-1:0] APP_HIGH = 9'h0FF;
  localparam [APP_W-1:0] APP_LOW = 9'h101;
  localparam signed [APP_W:0] SUM_HIGH = 10'sd255;
  localparam signed [APP_W:0] SUM_LOW = -10'sd255;
  localparam integer MAG_W = 5;
  localparam integer POS_W = 6;
  localparam integer COL_W = `WP_EDGE_COL_W;
  localparam integer SHIFT_W = `WP_EDGE_SHIFT_W;
  localparam integer IDX_W = `WP_EDGE_IDX_W;
  localparam integer MSG_W = MAG_W + 1;
  localparam integer WORD_W = LANES * APP_W;
  localparam integer CM_LANE_W = 2 * MAG_W + POS_W + 1;
  localparam integer PTR_W = $clog2(DEPTH);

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

  // Metadata carried down the write stages
  localparam integer M_COL_LSB = 0;
  localparam integer M_SHIFT_LSB = M_COL_LSB + COL_W;
  localparam integer M_EDGE_LSB = M_SHIFT_LSB + SHIFT_W;
  localparam integer M_LAST_BIT = M_EDGE_LSB + IDX_W;
  localparam integer M_ITER_LAST_BIT = M_LAST_BIT + 1;
  localparam integer META_W = M_ITER_LAST_BIT + 1;

  // Buffer pointers and the layer being written back
  reg  [              PTR_W-1:0] write_ptr_reg;
  reg  [              PTR_W-1:0] read_ptr_reg;
  reg  [              POS_W-1:0] left_reg;
  reg                            layer_active_reg;
  reg  [               CM_W-1:0] held_message_reg;
  wire [               WB_W-1:0] entry;
  wire [              PTR_W-1:0] write_ptr_next;
  wire [              PTR_W-1:0] read_ptr_next;
  wire [              POS_W-1:0] left_next;
  wire                           layer_active_next;
  wire                           wb_pop_next;
  wire [      BUFFER_COPIES-1:0] buffer_wen_copies;
  wire [      BUFFER_COPIES-1:0] buffer_ren_copies;
  wire [BUFFER_COPIES*PTR_W-1:0] buffer_waddr_copies;
  wire [BUFFER_COPIES*PTR_W-1:0] buffer_raddr_copies;

  assign wb_pop = s_ho_valid || layer_active_reg;

  assign write_ptr_next = clear ? {PTR_W{1'b0}} : write_ptr_reg + {{(PTR_W - 1) {1'b0}}, s_wb_valid};
  assign read_ptr_next = clear ? {PTR_W{1'b0}} : read_ptr_reg + {{(PTR_W - 1) {1'b0}}, wb_pop};
  assign left_next = clear ? {POS_W{1'b0}} : s_ho_valid ? s_ho_last_pos :
      layer_active_reg ? left_reg - 1'b1 : left_reg;
  assign layer_active_next = !clear && (s_ho_valid ? (s_ho_last_pos != {POS_W{1'b0}}) :
      layer_active_reg && (left_reg != 6'd1));
  assign wb_pop_next = s_ho_valid_next || layer_active_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg    <= {PTR_W{1'b0}};
      read_ptr_reg     <= {PTR_W{1'b0}};
      left_reg         <= {POS_W{1'b0}};
      layer_active_reg <= 1'b0;
    end else begin
      write_ptr_reg    <= write_ptr_next;
      read_ptr_reg     <= read_ptr_next;
      left_reg         <= left_next;
      layer_active_reg <= layer_active_next;
    end
  end

  // Register one copy of the buffer controls per group of macros
  genvar copy;
  for (copy = 0; copy < BUFFER_COPIES; copy = copy + 1) begin : g_buffer_copy
    (* keep *)reg             wen_reg;
    (* keep *)reg             ren_reg;
    (* keep *)reg [PTR_W-1:0] waddr_reg;
    (* keep *)reg [PTR_W-1:0] raddr_reg;

    always @(posedge clk) begin
      if (!rst_n) begin
        wen_reg   <= 1'b0;
        ren_reg   <= 1'b0;
        waddr_reg <= {PTR_W{1'b0}};
        raddr_reg <= {PTR_W{1'b0}};
      end else begin
        wen_reg   <= s_wb_valid_next;
        ren_reg   <= wb_pop_next;
        waddr_reg <= write_ptr_next;
        raddr_reg <= read_ptr_next;
      end
    end

    assign buffer_wen_copies[copy]                = wen_reg;
    assign buffer_ren_copies[copy]                = ren_reg;
    assign buffer_waddr_copies[copy*PTR_W+:PTR_W] = waddr_reg;
    assign buffer_raddr_copies[copy*PTR_W+:PTR_W] = raddr_reg;
  end

  wp_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WB_W),
      .COPIES(BUFFER_COPIES)
  ) u_buffer (
      .clk  (clk),
      .wen  (buffer_wen_copies),
      .waddr(buffer_waddr_copies),
      .wdata(s_wb_data),
      .ren  (buffer_ren_copies),
      .raddr(buffer_raddr_copies),
      .rdata(entry)
  );

  always @(posedge clk) begin
    if (s_ho_valid) held_message_reg <= s_ho_message;
  end

  // Count the position of the entry being read, because a layer is read in order
  reg [POS_W-1:0] entry_pos_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      entry_pos_reg <= {POS_W{1'b0}};
    end else if (s_ho_valid) begin
      entry_pos_reg <= {POS_W{1'b0}};
    end else if (layer_active_reg) begin
      entry_pos_reg <= entry_pos_reg + 1'b1;
    end
  end

  // Stage valids and metadata
  reg  [       5:1] valid_reg;
  reg  [META_W-1:0] meta2_reg;
  reg  [META_W-1:0] meta3_reg;
  reg  [ COL_W-1:0] col4_reg;
  reg  [ COL_W-1:0] col5_reg;
  wire [META_W-1:0] entry_meta;

  assign entry_meta[M_COL_LSB+:COL_W] = entry[WB_COL_LSB+:COL_W];
  assign entry_meta[M_SHIFT_LSB+:SHIFT_W] = entry[WB_SHIFT_LSB+:SHIFT_W];
  assign entry_meta[M_EDGE_LSB+:IDX_W] = entry[WB_EDGE_LSB+:IDX_W];
  assign entry_meta[M_LAST_BIT] = entry[WB_LAST_BIT];
  assign entry_meta[M_ITER_LAST_BIT] = entry[WB_ITER_LAST_BIT];

  wire [5:1] valid_next;

  assign valid_next = clear ? 5'd0 : {valid_reg[4:1], wb_pop};

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 5'd0;
    end else begin
      valid_reg <= valid_next;
    end
  end

  always @(posedge clk) begin
    meta2_reg <= entry_meta;
    meta3_reg <= meta2_reg;
    col4_reg  <= meta3_reg[M_COL_LSB+:COL_W];
    col5_reg  <= col4_reg;
  end

  // Add the new check message and note unsettled lanes. A lane is unsettled
  // when its hard decision changed or its new value is zero.
  reg        [WORD_W-1:0] app_reg;
  reg        [ LANES-1:0] sign_reg;
  reg        [ LANES-1:0] unsettled_reg;
  reg                     unsettled_any_reg;

  reg        [WORD_W-1:0] updated;
  reg        [ LANES-1:0] negative;
  reg        [ LANES-1:0] unsettled;
  reg signed [ APP_W-1:0] add_t;
  reg        [ MAG_W-1:0] add_min1;
  reg        [ MAG_W-1:0] add_min2;
  reg        [ POS_W-1:0] add_index;
  reg        [ MSG_W-1:0] add_magnitude;
  reg        [ MSG_W-1:0] add_message;
  reg signed [   APP_W:0] add_sum;
  reg signed [ APP_W-1:0] add_updated;
  integer                 lane;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      add_t = entry[WB_T_LSB+lane*APP_W+:APP_W];
      add_min1 = held_message_reg[lane*CM_LANE_W+CM_MIN1_LSB+:MAG_W];
      add_min2 = held_message_reg[lane*CM_LANE_W+CM_MIN2_LSB+:MAG_W];
      add_index = held_message_reg[lane*CM_LANE_W+CM_IDX_LSB+:POS_W];
      add_magnitude = {1'b0, (add_index == entry_pos_reg) ? add_min2 : add_min1};
      negative[lane] = held_message_reg[lane*CM_LANE_W+CM_SIGN_BIT] ^ add_t[APP_W-1];
      add_message = negative[lane] ? -add_magnitude : add_magnitude;
      add_sum        = {add_t[APP_W-1], add_t} + {{(APP_W + 1 - MSG_W) {add_message[MSG_W-1]}}, add_message};
      if (add_sum > SUM_HIGH) add_updated = APP_HIGH;
      else if (add_sum < SUM_LOW) add_updated = APP_LOW;
      else add_updated = add_sum[APP_W-1:0];
      updated[lane*APP_W+:APP_W] = add_updated;
      // Test the sum for zero ahead of the saturation, which never gives zero,
      // to keep the test off the saturation path
      unsettled[lane] = (add_updated[APP_W-1] ^ entry[WB_HARD_LSB+lane]) ||
          (add_sum == {(APP_W + 1) {1'b0}});
    end
  end

  always @(posedge clk) begin
    app_reg       <= updated;
    sign_reg      <= negative;
    unsettled_reg <= unsettled;
  end

  always @(posedge clk) begin
    unsettled_any_reg <= |unsettled_reg;
  end

  // Store the new message signs through one control copy per group of macros
  for (copy = 0; copy < SIGN_COPIES; copy = copy + 1) begin : g_sign_copy
    (* keep *)reg             wen_reg;
    (* keep *)reg [IDX_W-1:0] waddr_reg;

    always @(posedge clk) begin
      if (!rst_n) wen_reg <= 1'b0;
      else wen_reg <= valid_next[2];
      waddr_reg <= entry_meta[M_EDGE_LSB+:IDX_W];
    end

    assign sign_wr_en[copy]                = wen_reg;
    assign sign_wr_addr[copy*IDX_W+:IDX_W] = waddr_reg;
  end

  assign sign_wr_data = sign_reg;

  // Rotate back to column order and write the APP memory
  wp_ldpc_rotate #(
      .LANES  (LANES),
      .LANE_W (APP_W),
      .SHIFT_W(SHIFT_W),
      .INVERSE(1)
  ) u_rotate (
      .clk    (clk),
      .s_shift(meta2_reg[M_SHIFT_LSB+:SHIFT_W]),
      .s_data (app_reg),
      .m_data (app_wr_data)
  );

  assign app_wr_en        = valid_reg[5];
  assign app_wr_addr      = col5_reg;
  assign app_wr_en_next   = valid_next[5];
  assign app_wr_addr_next = col4_reg;

  assign event_valid      = valid_reg[3];
  assign event_last       = meta3_reg[M_LAST_BIT];
  assign event_iter_last  = meta3_reg[M_ITER_LAST_BIT];
  assign event_unsettled  = unsettled_any_reg;

  assign busy             = layer_active_reg || (|valid_reg);

endmodule
