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
    input  wire                      s_carried,
    input  wire                      s_end_given,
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
    input  wire                      s_carry_valid,
    input  wire [               3:0] s_carry_state,
    output wire                      m_end_valid,
    output wire [               3:0] m_end_state,
    output wire                      m_conflict,
    output wire                      m_table_enable,
    output wire                      m_table_bank,
    output wire [  `WP_BT_POS_W-1:0] m_table_position,
    input  wire [  2*`WP_STATES-1:0] s_table_data,
    output wire                      m_rd_valid,
    input  wire                      s_rd_ready,
    output wire [    `WP_SLOT_W-1:0] m_rd_slot,
    output wire [`WP_WORD_IDX_W-1:0] m_rd_word,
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
  localparam integer FLAG_W = 5;
  localparam integer SIDE_W = BRANCHES + FLAG_W;
  localparam [6:0] LENGTH_MIN = `WP_PMEM_MIN;
  localparam [6:0] LENGTH_MAX = `WP_PMEM_MAX;
  localparam [15:0] SEAM_BITS = 16'd4;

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
  reg carried_reg;
  reg end_given_reg;
  reg [15:0] join_step_reg;
  reg at_last_reg;
  reg at_join_reg;
  reg job_first_reg;
  reg [10:0] words_expected_reg;
  reg [2:0] prime_count_reg;

  // Binding fields
  reg [`WP_TARGET_W-1:0] target_reg;
  reg [`WP_DDNP_W-1:0] ddnp_reg;
  reg precode_reg;
  reg [3:0] start_state_reg;
  reg [6:0] pmem_reg;
  reg [`WP_B_SCALE_W-1:0] sdec_reg;
  reg table_bank_reg;

  wire [6:0] start_length = (s_bind[`WP_B_PMEM_LSB+:7] < LENGTH_MIN) ? LENGTH_MIN :
      (s_bind[`WP_B_PMEM_LSB+:7] > LENGTH_MAX) ? LENGTH_MAX : s_bind[`WP_B_PMEM_LSB+:7];

  wire tracking = (state_reg == ENG_PRIME && prime_count_reg != 3'd0) || (state_reg == ENG_RUN);
  wire feeding = (state_reg == ENG_RUN);
  wire start = (state_reg == ENG_IDLE) && s_start;
  wire advance;
  wire in_empty;
  wire in_idle;
  wire out_full;
  wire out_empty;
  wire [10:0] words_accepted;

  // Control
  wire flush_or_reset = !rst_n || dp_flush;
  wire clear_pipes = dp_flush || (discard && state_reg != ENG_IDLE) || start;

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
          end else if (words_accepted == words_expected_reg) begin
            state_reg <= ENG_IDLE;
            m_done    <= 1'b1;
          end
        end
        ENG_DISCARD: begin
          if (in_idle && out_empty) begin
            state_reg <= ENG_IDLE;
          end
        end
        default: state_reg <= ENG_IDLE;
      endcase
    end
  end

  assign m_busy = (state_reg != ENG_IDLE) || !in_idle;

  // Latch the window and its binding
  always @(posedge clk) begin
    if (start) begin
      slot_reg <= s_slot;
      last_step_reg <= s_last_step;
      first_window_reg <= s_first_window;
      last_window_reg <= s_last_window;
      carried_reg <= s_carried;
      end_given_reg <= s_end_given;
      join_step_reg <= s_out_start - 16'd1;
      job_first_reg <= s_job_first;
      emit_from_reg <= ((s_first_window || s_carried) ? s_out_start : s_out_start - SEAM_BITS) +
          {9'd0, start_length};
      out_from_reg <= s_out_start + {9'd0, start_length};
      words_expected_reg <= s_last_step[15:5] + 11'd1 - s_out_start[15:5];
      target_reg <= s_bind[`WP_B_TARGET_LSB+:`WP_TARGET_W];
      ddnp_reg <= s_bind[`WP_B_DDNP_LSB+:`WP_DDNP_W];
      precode_reg <= s_bind[`WP_B_PRE_EN_BIT];
      start_state_reg <= s_bind[`WP_B_START_LSB+:4];
      pmem_reg <= start_length;
      sdec_reg <= s_bind[`WP_B_SDEC_LSB+:`WP_B_SCALE_W];
      table_bank_reg <= s_bind[`WP_B_BT_BANK_BIT];
    end
  end

  // Count the steps
  wire [15:0] step_following = step_reg + 16'd1;

  always @(posedge clk) begin
    if (start) begin
      step_reg <= s_first_step;
    end else if (advance && feeding) begin
      step_reg <= step_following;
    end
  end

  // Mark the last step and the last warm-up step of a carried window one step ahead
  always @(posedge clk) begin
    if (flush_or_reset) begin
      at_last_reg <= 1'b0;
      at_join_reg <= 1'b0;
    end else if (start) begin
      at_last_reg <= (s_first_step == s_last_step);
      at_join_reg <= (s_first_step == s_out_start - 16'd1);
    end else if (advance && feeding) begin
      at_last_reg <= (step_following == last_step_reg);
      at_join_reg <= (step_following == join_step_reg);
    end
  end

  // Hold the feed until the end state or the carried start state has arrived
  wire seam_hold = (at_last_reg & end_given_reg & ~s_seam_valid) |
      (at_join_reg & carried_reg & ~s_carry_valid);

  // Walk the layout
  wire constrained;

  wp_sova_walk u_walk (
      .clk               (clk),
      .s_start           (start),
      .s_bind            (s_bind),
      .s_cursor_offset   (s_cursor_offset),
      .s_cursor_parity   (s_cursor_parity),
      .s_cursor_sys_count(s_cursor_sys_count),
      .s_cursor_par_count(s_cursor_par_count),
      .s_cursor_run      (s_cursor_run),
      .s_cursor_sys_index(s_cursor_sys_index),
      .s_cursor_position (s_cursor_position),
      .jump              (advance && state_reg == ENG_PRIME && prime_count_reg == 3'd5),
      .step              (advance && tracking),
      .m_constrained     (constrained),
      .m_position        (m_table_position)
  );

  // Read the input words
  wire feed = advance & feeding;
  wire [4:0] lane = step_reg[4:0];
  wire in_pop = feed & ((lane == 5'd31) | (step_reg == last_step_reg));
  wire [`WP_DWORD_W-1:0] head_word;

  assign m_rd_slot = slot_reg;

  wp_sova_in u_in (
      .clk         (clk),
      .rst_n       (rst_n),
      .dp_flush    (dp_flush),
      .discard     (discard),
      .s_start     (start),
      .s_first_word(s_first_step[15:5]),
      .s_last_word (s_last_step[15:5]),
      .clear       ((discard && state_reg != ENG_IDLE) || (state_reg == ENG_DISCARD) || start),
      .keep        (state_reg == ENG_PRIME || state_reg == ENG_RUN),
      .pop         (in_pop),
      .m_rd_valid  (m_rd_valid),
      .s_rd_ready  (s_rd_ready),
      .m_rd_word   (m_rd_word),
      .s_rsp_valid (s_rsp_valid),
      .s_rsp_data  (s_rsp_data),
      .m_empty     (in_empty),
      .m_idle      (in_idle),
      .m_head      (head_word)
  );

  // Pick the sample of the current step
  wire [`WP_SWORD_W-1:0] sample_word = head_word[`WP_SWORD_W-1:0];
  wire [`WP_LWORD_W-1:0] prior_word = head_word[`WP_DWORD_W-1:`WP_SWORD_W];
  wire [8:0] lane_sample = sample_word[9*lane+:9];
  wire [LLR_W-1:0] lane_prior = prior_word[LLR_W*lane+:LLR_W];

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
  wire flag_last = at_last_reg;
  wire flag_join = carried_reg & at_join_reg;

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
      feed_flags_reg       <= {flag_join, flag_last, flag_seam, flag_out, flag_emit};
      feed_constrained_reg <= constrained;
    end
  end

  assign m_table_enable = advance;
  assign m_table_bank   = table_bank_reg;

  // Branch metrics
  wire [SIDE_W-1:0] ddnp_side_in = {
    feed_flags_reg, feed_constrained_reg ? s_table_data : {BRANCHES{1'b1}}
  };
  wire ddnp_step;
  wire [4*STATES*BM_W-1:0] ddnp_bm;
  wire [SIDE_W-1:0] ddnp_side;
  wire [`WP_DDNP_STAGES*SIDE_W-1:0] ddnp_side_stages;
  wire [`WP_DDNP_STAGES-1:0] ddnp_step_stages;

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
      .m_side       (ddnp_side),
      .m_side_stages(ddnp_side_stages),
      .m_step_stages(ddnp_step_stages)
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
  wire acs_next_step;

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
      .m_both      (acs_both),
      .m_next_step (acs_next_step)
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

  // End mask from the seam state and the steps behind it
  localparam integer MASK_STEPS = `WP_END_MASK_STEPS;
  localparam integer LAST_FLAG = BRANCHES + 3;

  reg [MASK_STEPS-1:0] stage_valid;
  reg [MASK_STEPS-1:0] stage_last;
  reg [(MASK_STEPS-1)*BRANCHES-1:0] stage_enable;
  integer stage_index;

  // Order the stages from the difference stage back toward the feed
  always @* begin
    stage_valid[0] = acs_next_step;
    stage_last[0]  = flags_stage1_reg[3];
    for (stage_index = 1; stage_index < MASK_STEPS; stage_index = stage_index + 1) begin
      stage_valid[stage_index] = ddnp_step_stages[`WP_DDNP_STAGES-stage_index];
      stage_last[stage_index] =
          ddnp_side_stages[(`WP_DDNP_STAGES-stage_index)*SIDE_W+LAST_FLAG];
      stage_enable[(stage_index-1)*BRANCHES+:BRANCHES] =
          ddnp_side_stages[(`WP_DDNP_STAGES-stage_index)*SIDE_W+:BRANCHES];
    end
  end

  wire [STATES-1:0] end_mask;
  wire end_mask_on;

  wp_sova_mask u_mask (
      .clk           (clk),
      .rst_n         (rst_n),
      .advance       (advance),
      .clear         (clear_pipes),
      .cfg_end_given (end_given_reg),
      .seam_state    (s_seam_state),
      .s_stage_valid (stage_valid),
      .s_stage_last  (stage_last),
      .s_stage_enable(stage_enable),
      .m_mask        (end_mask),
      .m_mask_on     (end_mask_on)
  );

  // Path memory
  wire             pm_out_valid;
  wire             pm_end_valid;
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
      .s_join       (flags_stage2_reg[4]),
      .s_mask       (end_mask),
      .s_mask_on    (end_mask_on),
      .join_state   (s_carry_state),
      .seam_need    (end_given_reg),
      .seam_in_valid(s_seam_valid),
      .seam_in_state(s_seam_state),
      .m_keep       (keep),
      .m_end_valid  (pm_end_valid),
      .m_end_state  (m_end_state),
      .m_seam_valid (m_seam_valid),
      .m_seam_state (m_seam_state),
      .m_out_valid  (pm_out_valid),
      .m_out_label  (pm_out_label),
      .m_out_rel    (pm_out_rel),
      .m_out_bit    (pm_out_bit),
      .m_conflict   (m_conflict)
  );

  // Hand the free end state to a carried window
  assign m_end_valid = pm_end_valid & ~last_window_reg & ~end_given_reg;

  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire join_taken = advance & acs_step & flags_stage2_reg[4];
  /* verilator lint_on UNUSEDSIGNAL */

  // Extrinsic output
  wp_sova_out #(
      .REL_W(REL_W)
  ) u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .dp_flush    (dp_flush),
      .advance     (advance),
      .clear       (clear_pipes),
      .s_start     (start),
      .s_out_start (s_out_start),
      .s_sdet      (s_bind[`WP_B_SDET_LSB+:`WP_B_SCALE_W]),
      .abort       (discard && state_reg != ENG_IDLE && state_reg != ENG_DISCARD),
      .dropping    (state_reg == ENG_DISCARD),
      .s_feed      (feed),
      .s_feed_index(step_reg[6:0]),
      .s_feed_erase(lane_sample[8]),
      .s_feed_prior(prior_scaled),
      .s_valid     (pm_out_valid),
      .s_label     (pm_out_label),
      .s_rel       (pm_out_rel),
      .m_wr_valid  (m_wr_valid),
      .s_wr_ready  (s_wr_ready),
      .m_wr_word   (m_wr_word),
      .m_wr_data   (m_wr_data),
      .m_lowrel    (m_lowrel),
      .m_full      (out_full),
      .m_empty     (out_empty),
      .m_accepted  (words_accepted)
  );

  assign m_wr_slot = slot_reg;

  // Advance the whole datapath together
  assign advance   = !out_full && !(feeding && (in_empty || seam_hold));

endmodule
