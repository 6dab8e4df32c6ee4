// SOVA detector engine
`include "wp_defs.vh"

module wp_sova (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      dp_flush,
    input  wire                      discard,
    input  wire                      s_start,
    input  wire [    `WP_SLOT_W-1:0] s_slot,
    input  wire [              15:0] s_first_step,
    input  wire [              15:0] s_out_start,
    input  wire [              15:0] s_last_step,
    input  wire                      s_first_window,
    input  wire                      s_last_window,
    input  wire                      s_job_first,
    /* verilator lint_off UNUSEDSIGNAL */
    // The engine takes only the detector fields of the binding
    input  wire [    `WP_BIND_W-1:0] s_bind,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               8:0] s_cursor_offset,
    input  wire                      s_cursor_parity,
    input  wire [      `WP_NB_W-1:0] s_cursor_sys_count,
    input  wire [      `WP_MB_W-1:0] s_cursor_par_count,
    input  wire [  `WP_B_PPER_W-1:0] s_cursor_run,
    input  wire [              15:0] s_cursor_sys_index,
    input  wire [  `WP_BT_POS_W-1:0] s_cursor_position,
    output wire                      m_busy,
    output reg                       m_done,
    output wire                      m_seam_valid,
    output wire [               3:0] m_seam_state,
    input  wire                      s_seam_valid,
    input  wire [               3:0] s_seam_state,
    output wire                      m_conflict,
    output wire                      m_table_enable,
    output wire                      m_table_bank,
    output wire [  `WP_BT_POS_W-1:0] m_table_position,
    input  wire [  2*`WP_STATES-1:0] s_table_data,
    output reg                       m_rd_valid,
    input  wire                      s_rd_ready,
    output wire [    `WP_SLOT_W-1:0] m_rd_slot,
    output reg  [`WP_WORD_IDX_W-1:0] m_rd_word,
    input  wire                      s_rsp_valid,
    input  wire [   `WP_DWORD_W-1:0] s_rsp_data,
    output wire                      m_wr_valid,
    input  wire                      s_wr_ready,
    output wire [    `WP_SLOT_W-1:0] m_wr_slot,
    output wire [`WP_WORD_IDX_W-1:0] m_wr_word,
    output wire [   `WP_LWORD_W-1:0] m_wr_data,
    output wire                      m_lowrel
);

  localparam integer STATES = `WP_STATES;
  localparam integer BRANCHES = 2 * STATES;
  localparam integer BM_W = 12;
  localparam integer REL_W = 8;
  localparam integer LLR_W = `WP_LLR_W;
  localparam integer IN_DEPTH = 4;
  localparam [2:0] IN_LIMIT = 3'd3;
  localparam integer OUT_DEPTH = 4;
  localparam integer RING = 128;
  localparam integer FLAG_W = 4;
  localparam integer SIDE_W = BRANCHES + FLAG_W;
  localparam integer BLOCK_LAST = `WP_Z - 1;
  localparam [6:0] LENGTH_MIN = `WP_PMEM_MIN;
  localparam [6:0] LENGTH_MAX = `WP_PMEM_MAX;
  localparam [15:0] SEAM_BITS = 16'd4;
  localparam [8:0] PRIME_JUMP = 9'd92;
  localparam [2:0] RUN_FULL = 3'd5;

  localparam [2:0] ENG_IDLE = 3'd0;
  localparam [2:0] ENG_PRIME = 3'd1;
  localparam [2:0] ENG_RUN = 3'd2;
  localparam [2:0] ENG_TAIL = 3'd3;
  localparam [2:0] ENG_DISCARD = 3'd4;

  // Window descriptor
  reg [2:0] state_reg;
  reg [`WP_SLOT_W-1:0] slot_reg;
  reg [15:0] step_reg;
  reg [15:0] last_step_reg;
  reg [15:0] emit_from_reg;
  reg [15:0] out_from_reg;
  reg first_window_reg;
  reg last_window_reg;
  reg job_first_reg;
  reg [10:0] words_expected_reg;
  reg [10:0] words_accepted_reg;
  reg [2:0] prime_count_reg;

  reg [1:0] outstanding_reg;
  reg [2:0] out_count_reg;

  // Binding fields
  reg [`WP_TARGET_W-1:0] target_reg;
  reg [`WP_DDNP_W-1:0] ddnp_reg;
  reg precode_reg;
  reg [3:0] start_state_reg;
  reg [6:0] pmem_reg;
  reg [`WP_B_SCALE_W-1:0] sdet_reg;
  reg [`WP_B_SCALE_W-1:0] sdec_reg;
  reg table_enable_reg;
  reg table_bank_reg;
  reg [`WP_BT_POS_W-1:0] table_length_reg;
  reg [15:0] coded_reg;
  reg [`WP_NB_W-1:0] nb_reg;
  reg [`WP_MB_W-1:0] mb_reg;
  reg [`WP_B_PPER_W-1:0] pper_reg;

  // Layout walk
  reg [8:0] offset_reg;
  reg parity_reg;
  reg [`WP_NB_W-1:0] sys_count_reg;
  reg [`WP_MB_W-1:0] par_count_reg;
  reg [`WP_B_PPER_W-1:0] run_reg;
  reg [15:0] sys_index_reg;
  reg [`WP_BT_POS_W-1:0] position_reg;
  reg [2:0] coded_run_reg;

  wire [6:0] start_length = (s_bind[`WP_B_PMEM_LSB+:7] < LENGTH_MIN) ? LENGTH_MIN :
      (s_bind[`WP_B_PMEM_LSB+:7] > LENGTH_MAX) ? LENGTH_MAX : s_bind[`WP_B_PMEM_LSB+:7];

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

  wire tracking = (state_reg == ENG_PRIME && prime_count_reg != 3'd0) || (state_reg == ENG_RUN);
  wire feeding = (state_reg == ENG_RUN);
  wire advance;

  // Classify the current bit
  wire is_coded = ~parity_reg & (sys_index_reg < coded_reg);
  wire [2:0] coded_run_next = is_coded ? ((coded_run_reg == RUN_FULL) ? RUN_FULL :
      coded_run_reg + 3'd1) : 3'd0;
  wire constrained = table_enable_reg & (coded_run_next == RUN_FULL);

  // Step the layout walk by one bit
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

  // Control
  wire flush_or_reset = !rst_n || dp_flush;
  wire clear_pipes = dp_flush || (discard && state_reg != ENG_IDLE) ||
      (state_reg == ENG_IDLE && s_start);

  always @(posedge clk) begin
    if (flush_or_reset) begin
      state_reg       <= ENG_IDLE;
      prime_count_reg <= 3'd0;
      m_done          <= 1'b0;
    end else begin
      m_done <= 1'b0;
      case (state_reg)
        ENG_IDLE: begin
          if (s_start) begin
            state_reg       <= ENG_PRIME;
            prime_count_reg <= s_first_window ? 3'd0 : 3'd5;
          end
        end
        ENG_PRIME: begin
          if (discard) begin
            state_reg <= ENG_DISCARD;
          end else if (advance) begin
            if (prime_count_reg == 3'd0 || prime_count_reg == 3'd1) begin
              state_reg <= ENG_RUN;
            end
            if (prime_count_reg != 3'd0) begin
              prime_count_reg <= prime_count_reg - 3'd1;
            end
          end
        end
        ENG_RUN: begin
          if (discard) begin
            state_reg <= ENG_DISCARD;
          end else if (advance && step_reg == last_step_reg) begin
            state_reg <= ENG_TAIL;
          end
        end
        ENG_TAIL: begin
          if (discard) begin
            state_reg <= ENG_DISCARD;
          end else if (words_accepted_reg == words_expected_reg) begin
            state_reg <= ENG_IDLE;
            m_done    <= 1'b1;
          end
        end
        ENG_DISCARD: begin
          if (!m_rd_valid && outstanding_reg == 2'd0 && out_count_reg == 3'd0) begin
            state_reg <= ENG_IDLE;
          end
        end
        default: state_reg <= ENG_IDLE;
      endcase
    end
  end

  assign m_busy = (state_reg != ENG_IDLE) || (outstanding_reg != 2'd0);

  // Latch the window and its binding
  always @(posedge clk) begin
    if (state_reg == ENG_IDLE && s_start) begin
      slot_reg <= s_slot;
      last_step_reg <= s_last_step;
      first_window_reg <= s_first_window;
      last_window_reg <= s_last_window;
      job_first_reg <= s_job_first;
      emit_from_reg <= (s_first_window ? 16'd0 : s_out_start - SEAM_BITS) + {9'd0, start_length};
      out_from_reg <= s_out_start + {9'd0, start_length};
      words_expected_reg <= s_last_step[15:5] + 11'd1 - s_out_start[15:5];
      target_reg <= s_bind[`WP_B_TARGET_LSB+:`WP_TARGET_W];
      ddnp_reg <= s_bind[`WP_B_DDNP_LSB+:`WP_DDNP_W];
      precode_reg <= s_bind[`WP_B_PRE_EN_BIT];
      start_state_reg <= s_bind[`WP_B_START_LSB+:4];
      pmem_reg <= start_length;
      sdet_reg <= s_bind[`WP_B_SDET_LSB+:`WP_B_SCALE_W];
      sdec_reg <= s_bind[`WP_B_SDEC_LSB+:`WP_B_SCALE_W];
      table_enable_reg <= s_bind[`WP_B_BT_EN_BIT];
      table_bank_reg <= s_bind[`WP_B_BT_BANK_BIT];
      table_length_reg <= s_bind[`WP_B_BT_LEN_LSB+:`WP_BT_POS_W];
      coded_reg <= s_bind[`WP_B_CODED_LSB+:`WP_B_CODED_W];
      nb_reg <= s_bind[`WP_B_NB_LSB+:`WP_NB_W];
      mb_reg <= s_bind[`WP_B_MB_LSB+:`WP_MB_W];
      pper_reg <= s_bind[`WP_B_PPER_LSB+:`WP_B_PPER_W];
    end
  end

  // Walk the layout
  always @(posedge clk) begin
    if (state_reg == ENG_IDLE && s_start) begin
      offset_reg    <= s_cursor_offset;
      parity_reg    <= s_cursor_parity;
      sys_count_reg <= s_cursor_sys_count;
      par_count_reg <= s_cursor_par_count;
      run_reg       <= s_cursor_run;
      sys_index_reg <= s_cursor_sys_index;
      position_reg  <= s_cursor_position;
      coded_run_reg <= 3'd0;
      step_reg      <= s_first_step;
    end else if (advance && state_reg == ENG_PRIME && prime_count_reg == 3'd5) begin
      offset_reg    <= offset_reg + PRIME_JUMP;
      sys_index_reg <= sys_index_reg + (parity_reg ? 16'd0 : {7'd0, PRIME_JUMP});
      position_reg  <= position_jump;
    end else if (advance && tracking) begin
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
      if (feeding) begin
        step_reg <= step_reg + 16'd1;
      end
    end
  end

  // Input word requests
  reg [`WP_WORD_IDX_W-1:0] rd_last_reg;
  reg [2:0] in_count_reg;
  reg [1:0] in_head_reg;
  reg [1:0] in_tail_reg;
  reg [`WP_DWORD_W-1:0] in_word_reg[0:IN_DEPTH-1];
  reg reading_reg;

  wire rd_fire = m_rd_valid & s_rd_ready;
  wire in_pop;
  wire [2:0] in_reserved = in_count_reg + {1'b0, outstanding_reg};
  wire rd_issue = reading_reg && !m_rd_valid && (outstanding_reg != 2'd2) &&
      (in_reserved < IN_LIMIT) && !discard;
  // Keep answers only while the window reads, because answers to reads of an aborted window
  // can still arrive after the engine has gone idle
  wire rsp_keep = s_rsp_valid && (state_reg == ENG_PRIME || state_reg == ENG_RUN) && !dp_flush;

  assign m_rd_slot = slot_reg;

  always @(posedge clk) begin
    if (flush_or_reset) begin
      m_rd_valid  <= 1'b0;
      reading_reg <= 1'b0;
    end else begin
      if (state_reg == ENG_IDLE && s_start) begin
        reading_reg <= 1'b1;
        m_rd_word   <= s_first_step[15:5];
        rd_last_reg <= s_last_step[15:5];
      end else if (discard) begin
        reading_reg <= 1'b0;
      end
      if (rd_issue) begin
        m_rd_valid <= 1'b1;
      end else if (rd_fire) begin
        m_rd_valid <= 1'b0;
        m_rd_word  <= m_rd_word + 1'b1;
        if (m_rd_word == rd_last_reg) begin
          reading_reg <= 1'b0;
        end
      end
    end
  end

  // Count reads in flight, which still answer after a flush
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 2'd0;
    end else begin
      outstanding_reg <= outstanding_reg + {1'b0, rd_fire} - {1'b0, s_rsp_valid};
    end
  end

  always @(posedge clk) begin
    if (flush_or_reset || (discard && state_reg != ENG_IDLE) || (state_reg == ENG_DISCARD) ||
        (state_reg == ENG_IDLE && s_start)) begin
      in_count_reg <= 3'd0;
      in_head_reg  <= 2'd0;
      in_tail_reg  <= 2'd0;
    end else begin
      if (rsp_keep) begin
        in_word_reg[in_tail_reg] <= s_rsp_data;
        in_tail_reg              <= in_tail_reg + 2'd1;
      end
      if (in_pop) begin
        in_head_reg <= in_head_reg + 2'd1;
      end
      in_count_reg <= in_count_reg + {2'd0, rsp_keep} - {2'd0, in_pop};
    end
  end

  // Pick the sample of the current step
  wire [`WP_DWORD_W-1:0] head_word = in_word_reg[in_head_reg];
  wire [            4:0] lane = step_reg[4:0];
  wire [`WP_SWORD_W-1:0] sample_word = head_word[`WP_SWORD_W-1:0];
  wire [`WP_LWORD_W-1:0] prior_word = head_word[`WP_DWORD_W-1:`WP_SWORD_W];
  wire [            8:0] lane_sample = sample_word[9*lane+:9];
  wire [      LLR_W-1:0] lane_prior = prior_word[LLR_W*lane+:LLR_W];
  wire                   feed = advance & feeding;

  assign in_pop = feed & ((lane == 5'd31) | (step_reg == last_step_reg));

  // Scale the a priori input
  /* verilator lint_off UNUSEDSIGNAL */
  // The shift by three drops the low product bits
  wire signed [LLR_W+4:0] prior_product = $signed(lane_prior) * $signed({1'b0, sdec_reg});
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [LLR_W+1:0] prior_shifted = prior_product[LLR_W+4:3];
  wire signed [LLR_W-1:0] prior_scaled = job_first_reg ? {LLR_W{1'b0}} :
      (prior_shifted > 31) ? 6'sd31 : (prior_shifted < -31) ? -6'sd31 :
      prior_shifted[LLR_W-1:0];

  // Step flags
  wire flag_emit = (step_reg >= emit_from_reg);
  wire flag_out = (step_reg >= out_from_reg);
  wire flag_seam = ~first_window_reg & flag_emit & ~flag_out;
  wire flag_last = (step_reg == last_step_reg);

  // Feed stage
  reg feed_valid_reg;
  reg [`WP_SMP_W-1:0] feed_sample_reg;
  reg [`WP_SMP_W-1:0] feed_prev_reg;
  reg feed_erase_reg;
  reg [LLR_W-1:0] feed_prior_reg;
  reg [FLAG_W-1:0] feed_flags_reg;
  reg feed_constrained_reg;
  reg first_feed_reg;

  always @(posedge clk) begin
    if (flush_or_reset || clear_pipes) begin
      feed_valid_reg <= 1'b0;
      first_feed_reg <= 1'b1;
    end else if (advance) begin
      feed_valid_reg <= feed;
      if (feed) begin
        first_feed_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (feed) begin
      feed_sample_reg      <= lane_sample[`WP_SMP_W-1:0];
      feed_prev_reg        <= first_feed_reg ? {`WP_SMP_W{1'b0}} : feed_sample_reg;
      feed_erase_reg       <= lane_sample[8];
      feed_prior_reg       <= prior_scaled;
      feed_flags_reg       <= {flag_last, flag_seam, flag_out, flag_emit};
      feed_constrained_reg <= constrained;
    end
  end

  // Keep the a priori and erasure of each step until its output
  reg [LLR_W:0] ring_reg[0:RING-1];

  always @(posedge clk) begin
    if (feed) begin
      ring_reg[step_reg[6:0]] <= {lane_sample[8], prior_scaled};
    end
  end

  assign m_table_enable   = advance;
  assign m_table_bank     = table_bank_reg;
  assign m_table_position = position_reg;

  // Branch metrics
  wire [SIDE_W-1:0] ddnp_side_in = {
    feed_flags_reg, feed_constrained_reg ? s_table_data : {BRANCHES{1'b1}}
  };
  wire ddnp_step;
  wire [4*STATES*BM_W-1:0] ddnp_bm;
  wire [SIDE_W-1:0] ddnp_side;

  wp_ddnp #(
      .SIDE_W(SIDE_W),
      .BM_W  (BM_W)
  ) u_ddnp (
      .clk          (clk),
      .rst_n        (rst_n),
      .advance      (advance),
      .clear        (clear_pipes),
      .cfg_target   (target_reg),
      .cfg_ddnp     (ddnp_reg),
      .cfg_precode  (precode_reg),
      .s_step       (feed_valid_reg),
      .s_sample     (feed_sample_reg),
      .s_prev_sample(feed_prev_reg),
      .s_erase      (feed_erase_reg),
      .s_apriori    (feed_prior_reg),
      .s_side       (ddnp_side_in),
      .m_step       (ddnp_step),
      .m_bm         (ddnp_bm),
      .m_side       (ddnp_side)
  );

  // Add-compare-select
  wire                     acs_load = advance && state_reg == ENG_PRIME && (prime_count_reg == 3'd0 ||
      prime_count_reg == 3'd5);
  wire [       STATES-1:0] load_valid = first_window_reg ?
      ({{(STATES - 1) {1'b0}}, 1'b1} << start_state_reg) : {STATES{1'b1}};
  wire [STATES-1:0] keep;
  wire acs_step;
  wire [STATES*16-1:0] acs_metric;
  wire [STATES-1:0] acs_valid;
  wire [STATES-1:0] acs_decision;
  wire [STATES*16-1:0] acs_diff;
  wire [STATES-1:0] acs_both;

  wp_acs #(
      .METRIC_W(16),
      .BM_W    (BM_W)
  ) u_acs (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance     (advance),
      .clear       (clear_pipes),
      .s_load      (acs_load),
      .s_load_valid(load_valid),
      .s_step      (ddnp_step),
      .s_bm        (ddnp_bm),
      .s_enable    (ddnp_side[BRANCHES-1:0]),
      .s_keep      (keep),
      .m_step      (acs_step),
      .m_metric    (acs_metric),
      .m_valid     (acs_valid),
      .m_decision  (acs_decision),
      .m_diff      (acs_diff),
      .m_both      (acs_both)
  );

  // Align the step flags with the ACS results
  reg [FLAG_W-1:0] flags_stage1_reg;
  reg [FLAG_W-1:0] flags_stage2_reg;

  always @(posedge clk) begin
    if (advance) begin
      flags_stage1_reg <= ddnp_side[SIDE_W-1:BRANCHES];
      flags_stage2_reg <= flags_stage1_reg;
    end
  end

  // Path memory
  wire             pm_out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only
  wire             pm_out_bit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             pm_out_label;
  wire [REL_W-1:0] pm_out_rel;

  wp_sova_pm #(
      .METRIC_W(16),
      .REL_W   (REL_W)
  ) u_pm (
      .clk          (clk),
      .rst_n        (rst_n),
      .advance      (advance),
      .discard      (clear_pipes),
      .cfg_pmem     (pmem_reg),
      .cfg_precode  (precode_reg),
      .s_load       (acs_load),
      .s_step       (acs_step),
      .s_metric     (acs_metric),
      .s_valid      (acs_valid),
      .s_decision   (acs_decision),
      .s_diff       (acs_diff),
      .s_both       (acs_both),
      .s_emit       (flags_stage2_reg[0]),
      .s_out        (flags_stage2_reg[1]),
      .s_seam       (flags_stage2_reg[2]),
      .s_last       (flags_stage2_reg[3]),
      .seam_need    (~last_window_reg),
      .seam_in_valid(s_seam_valid),
      .seam_in_state(s_seam_state),
      .m_keep       (keep),
      .m_seam_valid (m_seam_valid),
      .m_seam_state (m_seam_state),
      .m_out_valid  (pm_out_valid),
      .m_out_label  (pm_out_label),
      .m_out_rel    (pm_out_rel),
      .m_out_bit    (pm_out_bit),
      .m_conflict   (m_conflict)
  );

  // Extrinsic output
  reg [15:0] out_pos_reg;
  reg llr1_valid_reg;
  reg signed [10:0] llr1_value_reg;
  reg llr1_erase_reg;
  reg llr2_valid_reg;
  reg signed [10:0] llr2_value_reg;
  reg llr2_erase_reg;
  reg llr3_valid_reg;
  reg [LLR_W-1:0] llr3_value_reg;
  reg llr3_low_reg;

  wire [LLR_W:0] ring_entry = ring_reg[out_pos_reg[6:0]];
  wire signed [10:0] posterior = pm_out_label ? -$signed(
      {3'd0, pm_out_rel}
  ) : $signed(
      {3'd0, pm_out_rel}
  );
  wire signed [10:0] prior_term = {{3{ring_entry[LLR_W-1]}}, ring_entry[LLR_W-1:0], 2'b00};
  /* verilator lint_off UNUSEDSIGNAL */
  // The shift by five drops the low product bits
  wire signed [15:0] llr_product = llr1_value_reg * $signed({1'b0, sdet_reg});
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [10:0] llr_shifted = llr2_value_reg;
  wire signed [LLR_W-1:0] llr_saturated = (llr_shifted > 31) ? 6'sd31 :
      (llr_shifted < -31) ? -6'sd31 : llr_shifted[LLR_W-1:0];
  wire [LLR_W-1:0] llr_final = llr2_erase_reg ? {LLR_W{1'b0}} : llr_saturated;

  always @(posedge clk) begin
    if (flush_or_reset || clear_pipes) begin
      llr1_valid_reg <= 1'b0;
      llr2_valid_reg <= 1'b0;
      llr3_valid_reg <= 1'b0;
    end else if (advance) begin
      llr1_valid_reg <= pm_out_valid;
      llr2_valid_reg <= llr1_valid_reg;
      llr3_valid_reg <= llr2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (state_reg == ENG_IDLE && s_start) begin
      out_pos_reg <= s_out_start;
    end else if (advance && pm_out_valid) begin
      out_pos_reg <= out_pos_reg + 16'd1;
    end
    if (advance) begin
      llr1_value_reg <= posterior - prior_term;
      llr1_erase_reg <= ring_entry[LLR_W];
      llr2_value_reg <= llr_product[15:5];
      llr2_erase_reg <= llr1_erase_reg;
      llr3_value_reg <= llr_final;
      llr3_low_reg   <= ($signed(llr_final) > -6'sd4) && ($signed(llr_final) < 6'sd4);
    end
  end

  // Assemble output words
  reg  [                  4:0] asm_lane_reg;
  reg  [`WP_LWORD_W-LLR_W-1:0] asm_word_reg;
  reg  [                  5:0] asm_low_reg;
  reg  [   `WP_WORD_IDX_W-1:0] asm_index_reg;

  wire                         asm_take = advance & llr3_valid_reg;
  wire                         asm_push = asm_take & (asm_lane_reg == 5'd31);
  wire [      `WP_LWORD_W-1:0] asm_word_next = {llr3_value_reg, asm_word_reg};
  wire [                  5:0] asm_low_next = asm_low_reg + {5'd0, llr3_low_reg};

  always @(posedge clk) begin
    if (flush_or_reset || clear_pipes) begin
      asm_lane_reg <= 5'd0;
      asm_low_reg  <= 6'd0;
    end else if (asm_take) begin
      asm_lane_reg <= asm_lane_reg + 5'd1;
      asm_low_reg  <= asm_push ? 6'd0 : asm_low_next;
    end
  end

  always @(posedge clk) begin
    if (state_reg == ENG_IDLE && s_start) begin
      asm_index_reg <= s_out_start[15:5];
    end else if (asm_push) begin
      asm_index_reg <= asm_index_reg + 1'b1;
    end
    if (asm_take) begin
      asm_word_reg <= asm_word_next[`WP_LWORD_W-1:LLR_W];
    end
  end

  // Output word buffer
  reg  [               1:0] out_head_reg;
  reg  [               1:0] out_tail_reg;
  reg  [   `WP_LWORD_W-1:0] out_data_reg                      [0:OUT_DEPTH-1];
  reg  [`WP_WORD_IDX_W-1:0] out_word_reg                      [0:OUT_DEPTH-1];
  reg  [               5:0] out_low_reg                       [0:OUT_DEPTH-1];
  reg  [               7:0] low_pending_reg;

  wire                      wr_fire = m_wr_valid & s_wr_ready;

  assign m_wr_valid = (out_count_reg != 3'd0);
  assign m_wr_slot  = slot_reg;
  assign m_wr_word  = out_word_reg[out_head_reg];
  assign m_wr_data  = out_data_reg[out_head_reg];

  // Keep only an offered word when a window is discarded
  always @(posedge clk) begin
    if (flush_or_reset) begin
      out_count_reg <= 3'd0;
      out_head_reg  <= 2'd0;
      out_tail_reg  <= 2'd0;
    end else if (discard && state_reg != ENG_IDLE && state_reg != ENG_DISCARD) begin
      if (wr_fire) begin
        out_count_reg <= 3'd0;
        out_head_reg  <= out_head_reg + 2'd1;
        out_tail_reg  <= out_head_reg + 2'd1;
      end else if (out_count_reg != 3'd0) begin
        out_count_reg <= 3'd1;
        out_tail_reg  <= out_head_reg + 2'd1;
      end else begin
        out_tail_reg <= out_head_reg;
      end
    end else begin
      if (asm_push && state_reg != ENG_DISCARD) begin
        out_data_reg[out_tail_reg] <= asm_word_next;
        out_word_reg[out_tail_reg] <= asm_index_reg;
        out_low_reg[out_tail_reg]  <= asm_low_next;
        out_tail_reg               <= out_tail_reg + 2'd1;
      end
      if (wr_fire) begin
        out_head_reg <= out_head_reg + 2'd1;
      end
      out_count_reg <= out_count_reg + {2'd0, asm_push && state_reg != ENG_DISCARD} -
          {2'd0, wr_fire};
    end
  end

  always @(posedge clk) begin
    if (flush_or_reset) begin
      words_accepted_reg <= 11'd0;
      low_pending_reg    <= 8'd0;
    end else begin
      if (state_reg == ENG_IDLE && s_start) begin
        words_accepted_reg <= 11'd0;
      end else if (wr_fire) begin
        words_accepted_reg <= words_accepted_reg + 11'd1;
      end
      low_pending_reg <= low_pending_reg + (wr_fire ? {2'd0, out_low_reg[out_head_reg]} : 8'd0) -
          {7'd0, m_lowrel};
    end
  end

  assign m_lowrel = (low_pending_reg != 8'd0);

  // Advance the whole datapath together
  assign advance  = (out_count_reg != OUT_DEPTH[2:0]) && !(feeding && in_count_reg == 3'd0);

endmodule
