// LDPC final pass output
`include "wp_defs.vh"

module wp_ldpc_final #(
    parameter integer LANES = `WP_Z,
    parameter integer DEPTH = 6
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       clear,
    input  wire                       s_valid,
    input  wire [      `WP_BLK_W-1:0] s_block,
    input  wire [                8:0] s_pad_from,
    input  wire                       s_parity,
    input  wire [                2:0] s_parity_index,
    input  wire [LANES*`WP_LLR_W-1:0] s_llr,
    input  wire [LANES*`WP_APP_W-1:0] s_app,
    output wire                       m_ext_valid,
    input  wire                       m_ext_ready,
    output wire [      `WP_BLK_W-1:0] m_ext_block,
    output wire [LANES*`WP_LLR_W-1:0] m_ext_data,
    output wire                       m_dec_valid,
    input  wire                       m_dec_ready,
    output wire [      `WP_BLK_W-1:0] m_dec_block,
    output wire [          LANES-1:0] m_dec_data,
    output wire                       delivered,
    output wire                       zero_valid,
    output wire                       zero_found
);

  localparam integer APP_W = `WP_APP_W;
  localparam integer LLR_W = `WP_LLR_W;
  localparam [LLR_W-1:0] LLR_HIGH = 6'h1F;
  localparam [LLR_W-1:0] LLR_LOW = 6'h21;
  localparam signed [APP_W:0] EXT_HIGH = 10'sd31;
  localparam signed [APP_W:0] EXT_LOW = -10'sd31;
  localparam integer BLK_W = `WP_BLK_W;
  localparam integer EXT_W = LANES * LLR_W;
  localparam integer ENTRY_W = BLK_W + EXT_W + LANES;
  localparam integer PTR_W = 3;
  localparam integer COUNT_W = 3;
  localparam integer LAST = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_ENTRY = LAST[PTR_W-1:0];
  localparam integer ZERO_GROUP = 8;
  localparam integer ZERO_GROUPS = LANES / ZERO_GROUP;

  // Lanes that the load inverted
  wire [LANES-1:0] inverted;

  wp_ldpc_mask #(
      .LANES(LANES)
  ) u_mask (
      .parity(s_parity),
      .index (s_parity_index),
      .mask  (inverted)
  );

  // Extrinsic and hard decision of each lane
  reg        [EXT_W-1:0] ext_word;
  reg        [LANES-1:0] hard_word;

  reg signed [APP_W-1:0] lane_app;
  reg signed [LLR_W-1:0] lane_llr;
  reg signed [  APP_W:0] lane_app_wide;
  reg signed [  APP_W:0] lane_llr_wide;
  reg signed [  APP_W:0] lane_minuend;
  reg signed [  APP_W:0] lane_subtrahend;
  reg signed [  APP_W:0] lane_difference;
  integer                lane;

  // An inverted lane swaps the operands and forms LLR - APP, the negated
  // difference. Saturation is symmetric, so the extrinsic comes out negated
  // without a second negation behind the subtractor.
  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_app = s_app[lane*APP_W+:APP_W];
      lane_llr = s_llr[lane*LLR_W+:LLR_W];
      lane_app_wide = {lane_app[APP_W-1], lane_app};
      lane_llr_wide = {{(APP_W + 1 - LLR_W) {lane_llr[LLR_W-1]}}, lane_llr};
      lane_minuend = inverted[lane] ? lane_llr_wide : lane_app_wide;
      lane_subtrahend = inverted[lane] ? lane_app_wide : lane_llr_wide;
      lane_difference = lane_minuend - lane_subtrahend;
      if (lane >= s_pad_from || lane_difference > EXT_HIGH) ext_word[lane*LLR_W+:LLR_W] = LLR_HIGH;
      else if (lane_difference < EXT_LOW) ext_word[lane*LLR_W+:LLR_W] = LLR_LOW;
      else ext_word[lane*LLR_W+:LLR_W] = lane_difference[LLR_W-1:0];
      hard_word[lane] = lane_app[APP_W-1];
    end
  end

  // Flag zero APP values per group of eight lanes. The macro output already
  // feeds the subtractors, so the groups are registered here and reduced in
  // the next cycle.
  reg     [ZERO_GROUPS-1:0] zero_groups;
  reg     [ZERO_GROUPS-1:0] zero_groups_reg;
  reg                       zero_valid_reg;
  integer                   group;
  integer                   member;

  always @* begin
    zero_groups = {ZERO_GROUPS{1'b0}};
    for (group = 0; group < ZERO_GROUPS; group = group + 1) begin
      for (member = 0; member < ZERO_GROUP; member = member + 1) begin
        if (s_app[(group*ZERO_GROUP+member)*APP_W+:APP_W] == {APP_W{1'b0}}) begin
          zero_groups[group] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) zero_valid_reg <= 1'b0;
    else zero_valid_reg <= s_valid;
  end

  always @(posedge clk) begin
    if (s_valid) zero_groups_reg <= zero_groups;
  end

  assign zero_valid = zero_valid_reg;
  assign zero_found = |zero_groups_reg;

  // Output queue, sized by the credits the load side holds. The six entries are kept as
  // separate flop rows because a few wide rows do not fill a RAM macro.
  wire [DEPTH*ENTRY_W-1:0] entries;
  reg  [        PTR_W-1:0] write_ptr_reg;
  reg  [        PTR_W-1:0] read_ptr_reg;
  reg  [      COUNT_W-1:0] count_reg;
  reg                      ext_sent_reg;
  reg                      dec_sent_reg;
  reg  [      ENTRY_W-1:0] head;
  wire                     head_valid;
  wire                     ext_done;
  wire                     dec_done;
  wire                     pop;

  assign head_valid = (count_reg != {COUNT_W{1'b0}});
  assign ext_done   = ext_sent_reg || m_ext_ready;
  assign dec_done   = dec_sent_reg || m_dec_ready;
  assign pop        = head_valid && ext_done && dec_done;

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      reg [ENTRY_W-1:0] entry_reg;

      always @(posedge clk) begin
        if (s_valid && write_ptr_reg == entry) entry_reg <= {s_block, hard_word, ext_word};
      end

      assign entries[entry*ENTRY_W+:ENTRY_W] = entry_reg;
    end
  endgenerate

  // Select the head row
  integer row;

  always @* begin
    head = {ENTRY_W{1'b0}};
    for (row = 0; row < DEPTH; row = row + 1) begin
      head = head | ({ENTRY_W{read_ptr_reg == row[PTR_W-1:0]}} & entries[row*ENTRY_W+:ENTRY_W]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
      ext_sent_reg  <= 1'b0;
      dec_sent_reg  <= 1'b0;
    end else begin
      if (s_valid)
        write_ptr_reg <= (write_ptr_reg == LAST_ENTRY) ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;
      if (pop) read_ptr_reg <= (read_ptr_reg == LAST_ENTRY) ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;
      count_reg    <= count_reg + {2'd0, s_valid} - {2'd0, pop};
      ext_sent_reg <= head_valid && !pop && ext_done;
      dec_sent_reg <= head_valid && !pop && dec_done;
    end
  end

  // Both channels present the head entry until each has taken it
  assign m_ext_valid = head_valid && !ext_sent_reg;
  assign m_ext_block = head[ENTRY_W-1-:BLK_W];
  assign m_ext_data  = head[EXT_W-1:0];
  assign m_dec_valid = head_valid && !dec_sent_reg;
  assign m_dec_block = head[ENTRY_W-1-:BLK_W];
  assign m_dec_data  = head[EXT_W+:LANES];
  assign delivered   = pop;

endmodule
