// SOVA layout walk
`include "wp_defs.vh"

module wp_sova_walk (
    input  wire                    clk,
    input  wire                    s_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // The walk takes only the layout and table fields of the binding
    input  wire [  `WP_BIND_W-1:0] s_bind,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [             8:0] s_cursor_offset,
    input  wire                    s_cursor_parity,
    input  wire [    `WP_NB_W-1:0] s_cursor_sys_count,
    input  wire [    `WP_MB_W-1:0] s_cursor_par_count,
    input  wire [`WP_B_PPER_W-1:0] s_cursor_run,
    input  wire [            15:0] s_cursor_sys_index,
    input  wire [`WP_BT_POS_W-1:0] s_cursor_position,
    input  wire                    jump,
    input  wire                    step,
    output wire                    m_constrained,
    output wire [`WP_BT_POS_W-1:0] m_position
);

  localparam integer BLOCK_LAST = `WP_Z - 1;
  localparam [8:0] PRIME_JUMP = 9'd92;
  localparam [2:0] RUN_FULL = 3'd5;

  // Remainder of the prime jump by the table length
  function automatic [`WP_BT_POS_W-1:0] jump_remainder;
    input [`WP_BT_POS_W-1:0] length;
    begin
      case (length)
        5'd3, 5'd5, 5'd6, 5'd9, 5'd10, 5'd15, 5'd18: jump_remainder = 5'd2;
        5'd7, 5'd13: jump_remainder = 5'd1;
        5'd8, 5'd11: jump_remainder = 5'd4;
        5'd12, 5'd14: jump_remainder = 5'd8;
        5'd16, 5'd20: jump_remainder = 5'd12;
        5'd17: jump_remainder = 5'd7;
        5'd19: jump_remainder = 5'd16;
        default: jump_remainder = 5'd0;
      endcase
    end
  endfunction

  // Binding fields
  reg                    table_enable_reg;
  reg [`WP_BT_POS_W-1:0] table_length_reg;
  reg [            15:0] coded_reg;
  reg [    `WP_NB_W-1:0] nb_reg;
  reg [    `WP_MB_W-1:0] mb_reg;
  reg [`WP_B_PPER_W-1:0] pper_reg;

  always @(posedge clk) begin
    if (s_start) begin
      table_enable_reg <= s_bind[`WP_B_BT_EN_BIT];
      table_length_reg <= s_bind[`WP_B_BT_LEN_LSB+:`WP_BT_POS_W];
      coded_reg        <= s_bind[`WP_B_CODED_LSB+:`WP_B_CODED_W];
      nb_reg           <= s_bind[`WP_B_NB_LSB+:`WP_NB_W];
      mb_reg           <= s_bind[`WP_B_MB_LSB+:`WP_MB_W];
      pper_reg         <= s_bind[`WP_B_PPER_LSB+:`WP_B_PPER_W];
    end
  end

  // Walk state
  reg [8:0] offset_reg;
  reg parity_reg;
  reg [`WP_NB_W-1:0] sys_count_reg;
  reg [`WP_MB_W-1:0] par_count_reg;
  reg [`WP_B_PPER_W-1:0] run_reg;
  reg [15:0] sys_index_reg;
  reg [`WP_BT_POS_W-1:0] position_reg;
  reg [2:0] coded_run_reg;

  // Classify the current bit
  wire is_coded = ~parity_reg & (sys_index_reg < coded_reg);
  wire [2:0] coded_run_next = is_coded ? ((coded_run_reg == RUN_FULL) ? RUN_FULL :
      coded_run_reg + 3'd1) : 3'd0;

  assign m_constrained = table_enable_reg & (coded_run_next == RUN_FULL);
  assign m_position    = position_reg;

  // Step the walk by one bit
  wire block_end = (offset_reg == BLOCK_LAST[8:0]);
  wire [`WP_NB_W-1:0] sys_count_step = sys_count_reg + {{(`WP_NB_W - 1) {1'b0}}, ~parity_reg};
  wire [`WP_MB_W-1:0] par_count_step = par_count_reg + {{(`WP_MB_W - 1) {1'b0}}, parity_reg};
  wire [`WP_B_PPER_W-1:0] run_step = parity_reg ? {`WP_B_PPER_W{1'b0}} :
      run_reg + {{(`WP_B_PPER_W - 1) {1'b0}}, 1'b1};
  wire next_parity = (par_count_step < mb_reg) &&
      ((sys_count_step == nb_reg - {3'd0, mb_reg}) ||
       ((pper_reg != {`WP_B_PPER_W{1'b0}}) && (run_step == pper_reg)));
  wire [`WP_BT_POS_W-1:0] position_inc = position_reg + {{(`WP_BT_POS_W - 1) {1'b0}}, 1'b1};
  wire [`WP_BT_POS_W-1:0] position_step = parity_reg ? position_reg :
      (position_inc == table_length_reg) ? {`WP_BT_POS_W{1'b0}} : position_inc;

  // Jump from the cursor to four bits before the warm-up
  wire [`WP_BT_POS_W:0] position_jump_sum = {1'b0, position_reg} + {1'b0, jump_remainder(
      table_length_reg
  )};
  wire [`WP_BT_POS_W-1:0] position_jump_wrap = position_jump_sum[`WP_BT_POS_W-1:0] -
      table_length_reg;
  wire [`WP_BT_POS_W-1:0] position_jump = parity_reg ? position_reg :
      (position_jump_sum >= {1'b0, table_length_reg}) ? position_jump_wrap :
      position_jump_sum[`WP_BT_POS_W-1:0];

  always @(posedge clk) begin
    if (s_start) begin
      offset_reg    <= s_cursor_offset;
      parity_reg    <= s_cursor_parity;
      sys_count_reg <= s_cursor_sys_count;
      par_count_reg <= s_cursor_par_count;
      run_reg       <= s_cursor_run;
      sys_index_reg <= s_cursor_sys_index;
      position_reg  <= s_cursor_position;
      coded_run_reg <= 3'd0;
    end else if (jump) begin
      offset_reg    <= offset_reg + PRIME_JUMP;
      sys_index_reg <= sys_index_reg + (parity_reg ? 16'd0 : {7'd0, PRIME_JUMP});
      position_reg  <= position_jump;
    end else if (step) begin
      coded_run_reg <= coded_run_next;
      sys_index_reg <= sys_index_reg + {15'd0, ~parity_reg};
      position_reg  <= position_step;
      if (block_end) begin
        offset_reg    <= 9'd0;
        parity_reg    <= next_parity;
        sys_count_reg <= sys_count_step;
        par_count_reg <= par_count_step;
        run_reg       <= run_step;
      end else begin
        offset_reg <= offset_reg + 9'd1;
      end
    end
  end

endmodule
