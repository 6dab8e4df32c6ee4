// SOVA path memory and emission
`include "wp_defs.vh"

module wp_sova_pm #(
    parameter integer METRIC_W = 16,
    parameter integer REL_W    = 8
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           advance,
    input  wire                           discard,
    input  wire [                    6:0] cfg_pmem,
    input  wire                           cfg_precode,
    input  wire                           s_load,
    input  wire                           s_step,
    input  wire [`WP_STATES*METRIC_W-1:0] s_metric,
    input  wire [         `WP_STATES-1:0] s_valid,
    input  wire [         `WP_STATES-1:0] s_decision,
    input  wire [`WP_STATES*METRIC_W-1:0] s_diff,
    input  wire [         `WP_STATES-1:0] s_both,
    input  wire                           s_emit,
    input  wire                           s_out,
    input  wire                           s_seam,
    input  wire                           s_last,
    input  wire                           s_join,
    input  wire [         `WP_STATES-1:0] s_mask,
    input  wire                           s_mask_on,
    input  wire [                    3:0] join_state,
    input  wire                           seam_need,
    input  wire                           seam_in_valid,
    input  wire [                    3:0] seam_in_state,
    output wire [         `WP_STATES-1:0] m_keep,
    output reg                            m_end_valid,
    output reg  [                    3:0] m_end_state,
    output reg                            m_seam_valid,
    output reg  [                    3:0] m_seam_state,
    output wire                           m_out_valid,
    output wire                           m_out_label,
    output wire [              REL_W-1:0] m_out_rel,
    output wire                           m_out_bit,
    output reg                            m_conflict
);

  localparam integer STATES = `WP_STATES;
  localparam integer DEPTH = `WP_PMEM_MAX;
  localparam integer COLS = DEPTH + 2;
  localparam integer REL_COLS = COLS - 1;
  localparam integer OUT_COL = DEPTH;
  localparam integer PREF_COL = DEPTH - 2;
  localparam [REL_W-1:0] REL_MAX = {REL_W{1'b1}};

  localparam [1:0] PM_RUN = 2'd0;
  localparam [1:0] PM_WAIT = 2'd1;
  localparam [1:0] PM_FLUSH = 2'd2;

  genvar t, c;
  integer col_index;
  integer pref_index;
  integer tap_index;
  integer mask_index;
  integer quarter_index;

  // Insertion column from the path memory length
  localparam [6:0] LENGTH_MIN = `WP_PMEM_MIN;
  localparam [6:0] LENGTH_MAX = `WP_PMEM_MAX;

  wire [6:0] length = (cfg_pmem < LENGTH_MIN) ? LENGTH_MIN :
      (cfg_pmem > LENGTH_MAX) ? LENGTH_MAX : cfg_pmem;
  wire [6:0] insert_at = LENGTH_MAX - length;
  reg [COLS-1:0] insert_col;

  // Decode the static length combinationally so that a load sees the new window's length
  always @* begin
    for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin
      insert_col[col_index] = (insert_at == col_index[6:0]);
    end
  end

  // Survivor bits and reliabilities
  reg [COLS-1:0] bits_reg[0:STATES-1];

  // Each reliability is its own register, gathered here, so that no memory is inferred
  wire [STATES*REL_COLS*REL_W-1:0] rel_all;

  reg [1:0] state_reg;
  reg [6:0] flush_count_reg;
  reg [1:0] wait_count_reg;
  reg [STATES-1:0] sigma_reg;
  reg [METRIC_W-1:0] sigma_metric_reg;
  reg [STATES-1:0] final_valid_reg;
  reg [STATES*REL_W-1:0] delta_reg;

  wire take_step = advance & s_step & (state_reg == PM_RUN);
  wire shift = advance & (state_reg == PM_FLUSH);

  // Emitted bit of each state
  wire [STATES-1:0] out_bits;

  generate
    for (t = 0; t < STATES; t = t + 1) begin : g_out_bit
      localparam integer PA = t / 2;
      localparam integer PB = t / 2 + STATES / 2;
      assign out_bits[t] = s_decision[t] ? bits_reg[PB][OUT_COL-1] : bits_reg[PA][OUT_COL-1];
    end
  endgenerate

  // Best state pipeline and preference tap
  reg [STATES-1:0] best_reg;
  reg [STATES-1:0] pref_tap_reg;
  wire preferred = |(best_reg & pref_tap_reg);

  // Steer the emission toward the end state with the end mask
  wire mask_hit = |(s_valid & s_mask);
  wire [STATES-1:0] steer = (s_mask_on & mask_hit) ? s_mask : {STATES{1'b1}};

  // Choose the emitted bit and invalidate disagreeing survivors
  wire exists_one = |(s_valid & steer & out_bits);
  wire exists_zero = |(s_valid & steer & ~out_bits);
  wire emitted = preferred ? exists_one : ~exists_zero;
  wire [STATES-1:0] agree = ~(out_bits ^{STATES{emitted}});
  wire filter = s_step & s_emit & (state_reg == PM_RUN);

  // Keep only the carried start state after the last warm-up step
  wire [STATES-1:0] join_onehot = {{(STATES - 1) {1'b0}}, 1'b1} << join_state;
  wire join_step = s_step & s_join & (state_reg == PM_RUN);
  wire join_ok = |(s_valid & join_onehot);

  assign m_keep = (join_step & join_ok) ? join_onehot : (filter ? agree : {STATES{1'b1}});

  wire [STATES-1:0] valid_kept = s_valid & m_keep;

  // Exchange survivors and update reliabilities
  generate
    for (t = 0; t < STATES; t = t + 1) begin : g_row
      localparam integer PA = t / 2;
      localparam integer PB = t / 2 + STATES / 2;
      localparam [3:0] T4 = t;

      wire [METRIC_W-1:0] diff = s_diff[t*METRIC_W+:METRIC_W];
      wire [METRIC_W-1:0] magnitude = diff[METRIC_W-1] ? (~diff + 1'b1) : diff;
      wire [REL_W-1:0] delta = (|magnitude[METRIC_W-1:REL_W]) ? REL_MAX : magnitude[REL_W-1:0];
      wire pick_b = s_decision[t];

      for (c = 0; c < COLS; c = c + 1) begin : g_col
        wire init_bit;
        if (c >= 3) begin : g_init_full
          assign init_bit = (insert_col[c] & T4[0]) | (insert_col[c-1] & T4[1]) |
              (insert_col[c-2] & T4[2]) | (insert_col[c-3] & T4[3]);
        end else if (c == 2) begin : g_init_2
          assign init_bit = (insert_col[c] & T4[0]) | (insert_col[c-1] & T4[1]) |
              (insert_col[c-2] & T4[2]);
        end else if (c == 1) begin : g_init_1
          assign init_bit = (insert_col[c] & T4[0]) | (insert_col[c-1] & T4[1]);
        end else begin : g_init_0
          assign init_bit = insert_col[c] & T4[0];
        end

        // Survivor bit
        wire shifted_bit;
        wire own_bit;
        if (c == 0) begin : g_first
          assign shifted_bit = T4[0];
          assign own_bit = bits_reg[t][c];
        end else begin : g_next
          assign shifted_bit = insert_col[c] ? T4[0] :
              (pick_b ? bits_reg[PB][c-1] : bits_reg[PA][c-1]);
          assign own_bit = bits_reg[t][c-1];
        end

        always @(posedge clk) begin
          if (s_load) begin
            bits_reg[t][c] <= init_bit;
          end else if (take_step) begin
            bits_reg[t][c] <= shifted_bit;
          end else if (shift) begin
            bits_reg[t][c] <= own_bit;
          end
        end

        // Reliability
        if (c < COLS - 1) begin : g_rel
          reg  [REL_W-1:0] rel_cell_reg;
          wire [REL_W-1:0] rel_new;
          wire [REL_W-1:0] rel_own;

          assign rel_all[(t*REL_COLS+c)*REL_W+:REL_W] = rel_cell_reg;

          if (c == 0) begin : g_rel_first
            assign rel_new = REL_MAX;
            assign rel_own = rel_all[(t*REL_COLS+c)*REL_W+:REL_W];
          end else begin : g_rel_next
            wire label_a = bits_reg[PA][c-1] ^ (cfg_precode & bits_reg[PA][c]);
            wire label_b = bits_reg[PB][c-1] ^ (cfg_precode & bits_reg[PB][c]);
            wire [REL_W-1:0] rel_survivor = pick_b ? rel_all[(PB*REL_COLS+c-1)*REL_W+:REL_W] :
                rel_all[(PA*REL_COLS+c-1)*REL_W+:REL_W];
            wire update = s_both[t] & (label_a ^ label_b) & (delta < rel_survivor);
            assign rel_new = insert_col[c] ? REL_MAX : (update ? delta : rel_survivor);
            assign rel_own = rel_all[(t*REL_COLS+c-1)*REL_W+:REL_W];
          end

          always @(posedge clk) begin
            if (s_load) begin
              rel_cell_reg <= REL_MAX;
            end else if (take_step) begin
              rel_cell_reg <= rel_new;
            end else if (shift) begin
              rel_cell_reg <= rel_own;
            end
          end
        end
      end
    end
  endgenerate

  // Compare every pair of metrics
  reg  [STATES*STATES-1:0] beats_reg;
  reg  [       STATES-1:0] valid_kept_reg;
  wire [STATES*STATES-1:0] beats_next;

  generate
    for (t = 0; t < STATES; t = t + 1) begin : g_beat_row
      for (c = 0; c < STATES; c = c + 1) begin : g_beat_col
        if (t < c) begin : g_upper
          wire [METRIC_W-1:0] difference = s_metric[c*METRIC_W+:METRIC_W] -
              s_metric[t*METRIC_W+:METRIC_W];
          assign beats_next[t*STATES+c] = ~difference[METRIC_W-1];
        end else if (t > c) begin : g_lower
          assign beats_next[t*STATES+c] = ~beats_next[c*STATES+t];
        end else begin : g_self
          assign beats_next[t*STATES+c] = 1'b1;
        end
      end
    end
  endgenerate

  // Hold the last processed step so that the window end sees its best state
  always @(posedge clk) begin
    if (take_step) begin
      beats_reg      <= beats_next;
      valid_kept_reg <= valid_kept;
    end
  end

  // Select the best state one-hot
  wire [STATES-1:0] best_next;

  generate
    for (t = 0; t < STATES; t = t + 1) begin : g_best
      assign best_next[t] = valid_kept_reg[t] & (&(beats_reg[t*STATES+:STATES] | ~valid_kept_reg));
    end
  endgenerate

  always @(posedge clk) begin
    if (s_load) begin
      best_reg     <= {STATES{1'b0}};
      pref_tap_reg <= {STATES{1'b0}};
    end else if (advance) begin
      best_reg <= best_next;
      for (pref_index = 0; pref_index < STATES; pref_index = pref_index + 1) begin
        pref_tap_reg[pref_index] <= bits_reg[pref_index][PREF_COL];
      end
    end
  end

  // Window end and flush control
  wire [STATES-1:0] seam_onehot = {{(STATES - 1) {1'b0}}, 1'b1} << seam_in_state;
  wire seam_ok = |(seam_onehot & final_valid_reg);
  wire seam_ready = ~seam_need | seam_in_valid;

  // A valid given end needs no best state, which is ready one cycle after the last step
  wire end_fixed = (seam_need & seam_in_valid & seam_ok) |
      ((wait_count_reg != 2'd0) & seam_ready);
  reg [METRIC_W-1:0] sigma_metric;
  integer m;


  always @* begin
    sigma_metric = {METRIC_W{1'b0}};
    for (m = 0; m < STATES; m = m + 1) begin
      sigma_metric = sigma_metric | ({METRIC_W{sigma_reg[m]}} & s_metric[m*METRIC_W+:METRIC_W]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || discard) begin
      state_reg       <= PM_RUN;
      wait_count_reg  <= 2'd0;
      flush_count_reg <= 7'd0;
      m_conflict      <= 1'b0;
    end else begin
      m_conflict <= advance & join_step & ~join_ok;
      if (advance) begin
        case (state_reg)
          PM_RUN: begin
            if (take_step && s_last) begin
              state_reg      <= PM_WAIT;
              wait_count_reg <= 2'd0;
            end
          end
          PM_WAIT: begin
            if (!end_fixed) begin
              wait_count_reg <= 2'd1;
            end else begin
              state_reg       <= PM_FLUSH;
              flush_count_reg <= length;
              m_conflict      <= seam_need & ~seam_ok;
            end
          end
          PM_FLUSH: begin
            flush_count_reg <= flush_count_reg - 7'd1;
            if (flush_count_reg == 7'd1) begin
              state_reg <= PM_RUN;
            end
          end
          default: state_reg <= PM_RUN;
        endcase
      end
    end
  end

  // Seam state, final valid set and metric offsets
  always @(posedge clk) begin
    if (take_step && s_last) begin
      final_valid_reg <= valid_kept;
    end
    if (advance && state_reg == PM_WAIT && end_fixed) begin
      sigma_reg <= (seam_need && seam_ok) ? seam_onehot : best_reg;
    end
  end

  // Form the end offsets during the flush
  // They load in every flush cycle, stalled or not, so they are ready two shifts after the
  // first, when the first terminal bit needs them. The metrics hold still over the flush.
  always @(posedge clk) begin
    if (state_reg == PM_FLUSH) begin
      sigma_metric_reg <= sigma_metric;
    end
  end

  generate
    for (t = 0; t < STATES; t = t + 1) begin : g_delta
      wire [METRIC_W-1:0] offset = s_metric[t*METRIC_W+:METRIC_W] - sigma_metric_reg;
      wire [REL_W-1:0] clamped = offset[METRIC_W-1] ? {REL_W{1'b0}} :
          (|offset[METRIC_W-2:REL_W]) ? REL_MAX : offset[REL_W-1:0];
      always @(posedge clk) begin
        if (state_reg == PM_FLUSH) begin
          delta_reg[t*REL_W+:REL_W] <= clamped;
        end
      end
    end
  endgenerate

  // Report the end state once it is fixed
  integer end_index;

  always @(posedge clk) begin
    if (!rst_n || discard) begin
      m_end_valid <= 1'b0;
    end else begin
      m_end_valid <= advance && state_reg == PM_WAIT && end_fixed;
    end
  end

  always @* begin
    m_end_state = 4'd0;
    for (end_index = 0; end_index < STATES; end_index = end_index + 1) begin
      m_end_state = m_end_state | ({4{sigma_reg[end_index]}} & end_index[3:0]);
    end
  end

  // Export the seam state of a warm-up window
  reg [1:0] seam_count_reg;
  reg [2:0] seam_shift_reg;

  always @(posedge clk) begin
    if (!rst_n || discard || s_load) begin
      seam_count_reg <= 2'd0;
      seam_shift_reg <= 3'd0;
      m_seam_valid   <= 1'b0;
      m_seam_state   <= 4'd0;
    end else begin
      m_seam_valid <= 1'b0;
      if (take_step && s_seam) begin
        seam_shift_reg <= {seam_shift_reg[1:0], emitted};
        seam_count_reg <= seam_count_reg + 2'd1;
        if (seam_count_reg == 2'd3) begin
          m_seam_valid <= 1'b1;
          m_seam_state <= {seam_shift_reg, emitted};
        end
      end
    end
  end

  // Tap the output column
  reg [STATES-1:0] tap_bit_reg;
  reg [STATES-1:0] tap_label_reg;
  reg [STATES*REL_W-1:0] tap_rel_reg;
  reg [1:0] out_pipe_reg;
  reg [1:0] term_pipe_reg;

  always @(posedge clk) begin
    if (advance) begin
      for (tap_index = 0; tap_index < STATES; tap_index = tap_index + 1) begin
        tap_bit_reg[tap_index] <= bits_reg[tap_index][OUT_COL];
        tap_label_reg[tap_index] <= bits_reg[tap_index][OUT_COL] ^ (cfg_precode & bits_reg[tap_index][OUT_COL+1]);
        tap_rel_reg[tap_index*REL_W+:REL_W] <= rel_all[(tap_index*REL_COLS+OUT_COL)*REL_W+:REL_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || discard) begin
      out_pipe_reg  <= 2'd0;
      term_pipe_reg <= 2'd0;
    end else if (advance) begin
      out_pipe_reg  <= {out_pipe_reg[0], (take_step & s_out) | shift};
      term_pipe_reg <= {term_pipe_reg[0], shift};
    end
  end

  // Select the soft output and mask the terminal competitors
  wire terminal = term_pipe_reg[1];
  wire [STATES-1:0] chooser = terminal ? sigma_reg : best_reg;
  wire chosen_bit = |(chooser & tap_bit_reg);
  wire chosen_label = |(chooser & tap_label_reg);
  reg [REL_W-1:0] chosen_rel;
  integer r;
  wire [STATES-1:0] competitor = {STATES{terminal}} & final_valid_reg & ~sigma_reg &
      (tap_label_reg ^ {STATES{chosen_label}});

  always @* begin
    chosen_rel = {REL_W{1'b0}};
    for (r = 0; r < STATES; r = r + 1) begin
      chosen_rel = chosen_rel | ({REL_W{chooser[r]}} & tap_rel_reg[r*REL_W+:REL_W]);
    end
  end

  reg [STATES*REL_W-1:0] masked_reg;
  reg [REL_W-1:0] rel_stage1_reg;
  reg label_stage1_reg;
  reg bit_stage1_reg;
  reg [4*REL_W-1:0] quarter_reg;
  reg [REL_W-1:0] rel_stage2_reg;
  reg label_stage2_reg;
  reg bit_stage2_reg;
  reg [REL_W-1:0] rel_out_reg;
  reg label_out_reg;
  reg bit_out_reg;
  reg [2:0] valid_stage_reg;

  always @(posedge clk) begin
    if (advance) begin
      for (mask_index = 0; mask_index < STATES; mask_index = mask_index + 1) begin
        masked_reg[mask_index*REL_W+:REL_W] <= competitor[mask_index] ? delta_reg[mask_index*REL_W+:REL_W] : REL_MAX;
      end
      rel_stage1_reg   <= chosen_rel;
      label_stage1_reg <= chosen_label;
      bit_stage1_reg   <= chosen_bit;
    end
  end

  // Reduce the competitor offsets to their minimum
  function automatic [REL_W-1:0] smaller;
    input [REL_W-1:0] a;
    input [REL_W-1:0] b;
    begin
      smaller = (b < a) ? b : a;
    end
  endfunction

  always @(posedge clk) begin
    if (advance) begin
      for (quarter_index = 0; quarter_index < 4; quarter_index = quarter_index + 1) begin
        quarter_reg[quarter_index*REL_W+:REL_W] <= smaller(
            smaller(
                masked_reg[(4*quarter_index)*REL_W+:REL_W],
                masked_reg[(4*quarter_index+1)*REL_W+:REL_W]
            ),
            smaller(
                masked_reg[(4*quarter_index+2)*REL_W+:REL_W],
                masked_reg[(4*quarter_index+3)*REL_W+:REL_W])
        );
      end
      rel_stage2_reg <= rel_stage1_reg;
      label_stage2_reg <= label_stage1_reg;
      bit_stage2_reg <= bit_stage1_reg;
      rel_out_reg <= smaller(
          smaller(
              smaller(
                  quarter_reg[0+:REL_W], quarter_reg[REL_W+:REL_W]
              ),
              smaller(
                  quarter_reg[2*REL_W+:REL_W], quarter_reg[3*REL_W+:REL_W])
          ),
          rel_stage2_reg
      );
      label_out_reg <= label_stage2_reg;
      bit_out_reg <= bit_stage2_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || discard) begin
      valid_stage_reg <= 3'd0;
    end else if (advance) begin
      valid_stage_reg <= {valid_stage_reg[1:0], out_pipe_reg[1]};
    end
  end

  assign m_out_valid = valid_stage_reg[2];
  assign m_out_label = label_out_reg;
  assign m_out_rel   = rel_out_reg;
  assign m_out_bit   = bit_out_reg;

endmodule
