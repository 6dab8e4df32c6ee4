// Detector array
`include "wp_defs.vh"

module wp_det (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    dp_flush,
    input  wire                                    tbl_wr_valid,
    input  wire [                  `WP_TSEL_W-1:0] tbl_wr_sel,
    input  wire                                    tbl_wr_bank,
    input  wire [                 `WP_TADDR_W-1:0] tbl_wr_addr,
    input  wire [                            31:0] tbl_wr_data,
    input  wire                                    job_valid,
    output wire                                    job_ready,
    input  wire [                  `WP_SLOT_W-1:0] job_slot,
    input  wire [                `WP_TU_SEQ_W-1:0] job_seq,
    input  wire                                    job_first,
    input  wire [                  `WP_BIND_W-1:0] job_bind,
    input  wire [`WP_SLOTS*(`WP_WORD_IDX_W+1)-1:0] slot_words,
    input  wire                                    res_active,
    input  wire [                  `WP_SLOT_W-1:0] res_slot,
    input  wire [                            15:0] res_cycles,
    input  wire                                    det_cancel,
    input  wire [                  `WP_SLOT_W-1:0] det_cancel_slot,
    output wire                                    det_cancel_done,
    output wire                                    job_done_valid,
    output wire [                  `WP_SLOT_W-1:0] job_done_slot,
    output wire [                             3:0] det_lowrel_inc,
    output wire [                 `WP_ENGINES-1:0] drd_valid,
    input  wire [                 `WP_ENGINES-1:0] drd_ready,
    output wire [      `WP_ENGINES*`WP_SLOT_W-1:0] drd_slot,
    output wire [  `WP_ENGINES*`WP_WORD_IDX_W-1:0] drd_word,
    input  wire [                 `WP_ENGINES-1:0] drd_rsp_valid,
    input  wire [     `WP_ENGINES*`WP_DWORD_W-1:0] drd_rsp_data,
    output wire [                 `WP_ENGINES-1:0] dwr_valid,
    input  wire [                 `WP_ENGINES-1:0] dwr_ready,
    output wire [      `WP_ENGINES*`WP_SLOT_W-1:0] dwr_slot,
    output wire [  `WP_ENGINES*`WP_WORD_IDX_W-1:0] dwr_word,
    output wire [     `WP_ENGINES*`WP_LWORD_W-1:0] dwr_data
);

  localparam integer ENGINES = `WP_ENGINES;
  localparam integer JOBS = 4;
  localparam integer STATES = `WP_STATES;
  localparam integer WORD_W = `WP_WORD_IDX_W + 1;
  localparam [15:0] WINDOW_STRIDE = 16'd512;
  localparam [15:0] WINDOW_SPAN = 16'd511;
  localparam [15:0] WARMUP = 16'd32;
  localparam [15:0] ESTIMATE_PAD = 16'd64;
  localparam [1:0] THIRD_LAST = 2'd2;
  localparam [15:0] THIRD_BITS = 16'd128;
  localparam [6:0] LENGTH_MIN = `WP_PMEM_MIN;
  localparam [6:0] LENGTH_MAX = `WP_PMEM_MAX;
  localparam [2:0] STEPS_FIRST = 3'd3;
  localparam [2:0] STEPS_NEXT = 3'd4;

  genvar e;

  // Remainder of a third of a block by the table length
  function automatic [`WP_BT_POS_W-1:0] third_remainder;
    input [`WP_BT_POS_W-1:0] length;
    begin
      case (length)
        5'd3, 5'd6, 5'd7, 5'd9, 5'd14, 5'd18: third_remainder = 5'd2;
        5'd5: third_remainder = 5'd3;
        5'd10, 5'd12, 5'd15, 5'd20: third_remainder = 5'd8;
        5'd11: third_remainder = 5'd7;
        5'd13: third_remainder = 5'd11;
        5'd17: third_remainder = 5'd9;
        5'd19: third_remainder = 5'd14;
        default: third_remainder = 5'd0;
      endcase
    end
  endfunction

  // Job entries
  reg  [        JOBS-1:0] job_valid_reg;
  reg  [        JOBS-1:0] job_cancel_reg;
  reg  [        JOBS-1:0] job_first_reg;
  reg  [  `WP_SLOT_W-1:0] job_slot_reg          [   0:JOBS-1];
  reg  [`WP_TU_SEQ_W-1:0] job_seq_reg           [   0:JOBS-1];
  reg  [  `WP_BIND_W-1:0] job_bind_reg          [   0:JOBS-1];
  reg  [             6:0] job_window_reg        [   0:JOBS-1];
  reg  [             6:0] job_last_reg          [   0:JOBS-1];
  reg  [            15:0] job_end_reg           [   0:JOBS-1];
  reg  [             6:0] job_length_reg        [   0:JOBS-1];
  reg  [             3:0] job_running_reg       [   0:JOBS-1];

  // Next window of each job
  reg  [            15:0] next_first_reg        [   0:JOBS-1];
  reg  [            15:0] next_start_reg        [   0:JOBS-1];
  reg  [            15:0] next_last_reg         [   0:JOBS-1];
  reg  [      WORD_W-1:0] next_words_reg        [   0:JOBS-1];
  reg  [            15:0] next_cycles_reg       [   0:JOBS-1];

  // Layout cursor of each job
  reg  [             1:0] cur_third_reg         [   0:JOBS-1];
  reg  [        JOBS-1:0] cur_parity_reg;
  reg  [    `WP_NB_W-1:0] cur_sys_count_reg     [   0:JOBS-1];
  reg  [    `WP_MB_W-1:0] cur_par_count_reg     [   0:JOBS-1];
  reg  [`WP_B_PPER_W-1:0] cur_run_reg           [   0:JOBS-1];
  reg  [            15:0] cur_sys_index_reg     [   0:JOBS-1];
  reg  [`WP_BT_POS_W-1:0] cur_position_reg      [   0:JOBS-1];
  reg  [             2:0] cur_pending_reg       [   0:JOBS-1];

  // Engine bookkeeping
  reg  [     ENGINES-1:0] eng_active_reg;
  reg  [     ENGINES-1:0] eng_start_reg;
  reg  [             1:0] eng_job_reg           [0:ENGINES-1];
  reg  [             6:0] eng_window_reg        [0:ENGINES-1];
  reg  [     ENGINES-1:0] eng_seam_valid_reg;
  reg  [             3:0] eng_seam_state_reg    [0:ENGINES-1];
  wire [     ENGINES-1:0] eng_busy;
  wire [     ENGINES-1:0] eng_done;
  wire [     ENGINES-1:0] eng_seam_valid;
  wire [   4*ENGINES-1:0] eng_seam_state;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only
  wire [     ENGINES-1:0] eng_conflict;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     ENGINES-1:0] eng_lowrel;
  wire [     ENGINES-1:0] eng_discard;

  // Shared window descriptor
  reg  [  `WP_SLOT_W-1:0] desc_slot_reg;
  reg  [            15:0] desc_first_reg;
  reg  [            15:0] desc_start_reg;
  reg  [            15:0] desc_last_reg;
  reg                     desc_first_window_reg;
  reg                     desc_last_window_reg;
  reg                     desc_job_first_reg;
  reg  [  `WP_BIND_W-1:0] desc_bind_reg;
  reg  [             8:0] desc_offset_reg;
  reg                     desc_parity_reg;
  reg  [    `WP_NB_W-1:0] desc_sys_count_reg;
  reg  [    `WP_MB_W-1:0] desc_par_count_reg;
  reg  [`WP_B_PPER_W-1:0] desc_run_reg;
  reg  [            15:0] desc_sys_index_reg;
  reg  [`WP_BT_POS_W-1:0] desc_position_reg;

  // Cancel and done reporting
  reg                     cancel_pending_reg;
  reg  [  `WP_SLOT_W-1:0] cancel_slot_reg;
  reg                     cancel_done_reg;
  reg                     done_valid_reg;
  reg  [  `WP_SLOT_W-1:0] done_slot_reg;
  reg  [             3:0] lowrel_reg;

  // Age order of the jobs
  reg  [        JOBS-1:0] older                 [   0:JOBS-1];

  always @* begin : age_order
    integer j;
    integer k;

    for (j = 0; j < JOBS; j = j + 1) begin
      for (k = 0; k < JOBS; k = k + 1) begin
        older[j][k] = (j == k) || (((job_seq_reg[k] - job_seq_reg[j]) & 8'h80) == 8'h00);
      end
    end
  end

  // Accept a job into a free entry
  reg [JOBS-1:0] slot_taken;
  reg [JOBS-1:0] free_entry;
  reg [     1:0] free_index;
  reg            free_any;

  always @* begin : free_search
    integer j;

    slot_taken = {JOBS{1'b0}};
    free_any   = 1'b0;
    free_index = 2'd0;
    free_entry = ~job_valid_reg;
    for (j = 0; j < JOBS; j = j + 1) begin
      slot_taken[j] = job_valid_reg[j] && (job_slot_reg[j] == job_slot);
    end
    for (j = JOBS - 1; j >= 0; j = j - 1) begin
      if (free_entry[j]) begin
        free_any   = 1'b1;
        free_index = j[1:0];
      end
    end
  end

  assign job_ready = rst_n && !dp_flush && free_any && !(|slot_taken) &&
      !(cancel_pending_reg && cancel_slot_reg == job_slot);

  wire job_fire = job_valid && job_ready;

  // Codeword geometry of the offered job
  wire [`WP_NB_W-1:0] offer_nb = job_bind[`WP_B_NB_LSB+:`WP_NB_W];
  wire [15:0] offer_end = {1'b0, offer_nb, 8'd0} + {2'b0, offer_nb, 7'd0} - 16'd1;
  wire [6:0] offer_pmem = job_bind[`WP_B_PMEM_LSB+:7];
  wire [6:0] offer_length = (offer_pmem < LENGTH_MIN) ? LENGTH_MIN :
      (offer_pmem > LENGTH_MAX) ? LENGTH_MAX : offer_pmem;
  wire [15:0] offer_last = (offer_end < WINDOW_SPAN) ? offer_end : WINDOW_SPAN;

  // Find the oldest job with a window that may start
  reg [JOBS-1:0] eligible;
  reg [JOBS-1:0] pick;
  reg [1:0] pick_index;
  reg pick_any;

  always @* begin : window_pick
    integer j;

    for (j = 0; j < JOBS; j = j + 1) begin
      eligible[j] = job_valid_reg[j] && !job_cancel_reg[j] &&
          (job_window_reg[j] <= job_last_reg[j]) && (cur_pending_reg[j] == 3'd0) &&
          (slot_words[job_slot_reg[j]*WORD_W+:WORD_W] >= next_words_reg[j]) &&
          (!res_active || (job_slot_reg[j] == res_slot) || (next_cycles_reg[j] <= res_cycles)) &&
          !(cancel_pending_reg && (job_slot_reg[j] == cancel_slot_reg));
    end
    pick_any   = 1'b0;
    pick_index = 2'd0;
    for (j = 0; j < JOBS; j = j + 1) begin
      pick[j] = eligible[j] && ((older[j] | ~eligible) == {JOBS{1'b1}});
    end
    for (j = JOBS - 1; j >= 0; j = j - 1) begin
      if (pick[j]) begin
        pick_any   = 1'b1;
        pick_index = j[1:0];
      end
    end
  end

  // Find a free engine
  reg [  ENGINES-1:0] engine_free;
  reg [`WP_ENG_W-1:0] free_engine;
  reg                 free_engine_any;

  always @* begin : engine_search
    integer k;

    engine_free     = ~eng_active_reg & ~eng_busy & ~eng_start_reg;
    free_engine_any = 1'b0;
    free_engine     = {`WP_ENG_W{1'b0}};
    for (k = ENGINES - 1; k >= 0; k = k - 1) begin
      if (engine_free[k]) begin
        free_engine_any = 1'b1;
        free_engine     = k[`WP_ENG_W-1:0];
      end
    end
  end

  wire dispatch = pick_any && free_engine_any && !dp_flush;

  // Step the next window of the picked job
  wire [15:0] picked_start = next_start_reg[pick_index];
  wire [15:0] step_start = picked_start + WINDOW_STRIDE;
  wire [15:0] step_first = step_start - WARMUP;
  wire [15:0] step_span_end = step_start + WINDOW_SPAN;
  wire [15:0] step_last = (job_end_reg[pick_index] < step_span_end) ? job_end_reg[pick_index] :
      step_span_end;

  // Jobs that have finished or drained after a cancel
  reg [JOBS-1:0] complete;
  reg [JOBS-1:0] drained;
  reg [JOBS-1:0] report;
  reg [1:0] report_index;
  reg report_any;

  always @* begin : report_pick
    integer j;

    for (j = 0; j < JOBS; j = j + 1) begin
      complete[j] = job_valid_reg[j] && !job_cancel_reg[j] &&
          (job_window_reg[j] > job_last_reg[j]) && (job_running_reg[j] == 4'd0) &&
          !(cancel_pending_reg && (job_slot_reg[j] == cancel_slot_reg));
      drained[j] = job_valid_reg[j] && job_cancel_reg[j] && (job_running_reg[j] == 4'd0);
    end
    report_any   = 1'b0;
    report_index = 2'd0;
    for (j = 0; j < JOBS; j = j + 1) begin
      report[j] = complete[j] && ((older[j] | ~complete) == {JOBS{1'b1}});
    end
    for (j = JOBS - 1; j >= 0; j = j - 1) begin
      if (report[j]) begin
        report_any   = 1'b1;
        report_index = j[1:0];
      end
    end
  end

  // Count windows that finish per job
  reg [3:0] finishing[0:JOBS-1];

  always @* begin : finish_count
    integer j;
    integer k;

    for (j = 0; j < JOBS; j = j + 1) begin
      finishing[j] = 4'd0;
      for (k = 0; k < ENGINES; k = k + 1) begin
        if (eng_active_reg[k] && eng_job_reg[k] == j[1:0] &&
            (eng_done[k] || (eng_discard[k] && !eng_busy[k] && !eng_start_reg[k]))) begin
          finishing[j] = finishing[j] + 4'd1;
        end
      end
    end
  end

  // Advance each cursor by a third of a block
  wire [`WP_BT_POS_W-1:0] cursor_position_next [0:JOBS-1];
  wire [        JOBS-1:0] cursor_parity_next;
  wire [    `WP_NB_W-1:0] cursor_sys_count_next[0:JOBS-1];
  wire [    `WP_MB_W-1:0] cursor_par_count_next[0:JOBS-1];
  wire [`WP_B_PPER_W-1:0] cursor_run_next      [0:JOBS-1];

  genvar c;
  generate
    for (c = 0; c < JOBS; c = c + 1) begin : g_cursor
      wire [`WP_BT_POS_W-1:0] length = job_bind_reg[c][`WP_B_BT_LEN_LSB+:`WP_BT_POS_W];
      wire [`WP_NB_W-1:0] nb = job_bind_reg[c][`WP_B_NB_LSB+:`WP_NB_W];
      wire [`WP_MB_W-1:0] mb = job_bind_reg[c][`WP_B_MB_LSB+:`WP_MB_W];
      wire [`WP_B_PPER_W-1:0] pper = job_bind_reg[c][`WP_B_PPER_LSB+:`WP_B_PPER_W];
      wire [`WP_BT_POS_W:0] sum = {1'b0, cur_position_reg[c]} + {1'b0, third_remainder(length)};
      wire [`WP_BT_POS_W-1:0] wrapped = sum[`WP_BT_POS_W-1:0] - length;
      wire parity = cur_parity_reg[c];

      assign cursor_position_next[c] = (sum >= {1'b0, length}) ? wrapped : sum[`WP_BT_POS_W-1:0];
      assign cursor_sys_count_next[c] = cur_sys_count_reg[c] + {{(`WP_NB_W - 1) {1'b0}}, ~parity};
      assign cursor_par_count_next[c] = cur_par_count_reg[c] + {{(`WP_MB_W - 1) {1'b0}}, parity};
      assign cursor_run_next[c] = parity ? {`WP_B_PPER_W{1'b0}} :
          cur_run_reg[c] + {{(`WP_B_PPER_W - 1) {1'b0}}, 1'b1};
      assign cursor_parity_next[c] = (cursor_par_count_next[c] < mb) &&
          ((cursor_sys_count_next[c] == nb - {3'd0, mb}) ||
           ((pper != {`WP_B_PPER_W{1'b0}}) && (cursor_run_next[c] == pper)));
    end
  endgenerate

  // Update the job entries
  always @(posedge clk) begin : entry_state
    integer j;

    if (!rst_n || dp_flush) begin
      job_valid_reg  <= {JOBS{1'b0}};
      job_cancel_reg <= {JOBS{1'b0}};
    end else begin
      for (j = 0; j < JOBS; j = j + 1) begin
        if (job_fire && free_index == j[1:0]) begin
          job_valid_reg[j]  <= 1'b1;
          job_cancel_reg[j] <= 1'b0;
        end else if (report_any && report_index == j[1:0]) begin
          job_valid_reg[j] <= 1'b0;
        end else if (drained[j]) begin
          job_valid_reg[j]  <= 1'b0;
          job_cancel_reg[j] <= 1'b0;
        end else if (cancel_pending_reg && job_valid_reg[j] && job_slot_reg[j] == cancel_slot_reg) begin
          job_cancel_reg[j] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : entry_fields
    integer j;

    for (j = 0; j < JOBS; j = j + 1) begin
      if (job_fire && free_index == j[1:0]) begin
        job_slot_reg[j]      <= job_slot;
        job_seq_reg[j]       <= job_seq;
        job_first_reg[j]     <= job_first;
        job_bind_reg[j]      <= job_bind;
        job_window_reg[j]    <= 7'd0;
        job_last_reg[j]      <= offer_end[15:9];
        job_end_reg[j]       <= offer_end;
        job_length_reg[j]    <= offer_length;
        job_running_reg[j]   <= 4'd0;
        next_first_reg[j]    <= 16'd0;
        next_start_reg[j]    <= 16'd0;
        next_last_reg[j]     <= offer_last;
        next_words_reg[j]    <= {1'b0, offer_last[15:5]} + 1'b1;
        next_cycles_reg[j]   <= offer_last + 16'd1 + {9'd0, offer_length} + ESTIMATE_PAD;
        cur_third_reg[j]     <= 2'd0;
        cur_parity_reg[j]    <= 1'b0;
        cur_sys_count_reg[j] <= {`WP_NB_W{1'b0}};
        cur_par_count_reg[j] <= {`WP_MB_W{1'b0}};
        cur_run_reg[j]       <= {`WP_B_PPER_W{1'b0}};
        cur_sys_index_reg[j] <= 16'd0;
        cur_position_reg[j]  <= {`WP_BT_POS_W{1'b0}};
        cur_pending_reg[j]   <= 3'd0;
      end else begin
        job_running_reg[j] <= job_running_reg[j] - finishing[j] +
            {3'd0, dispatch && pick_index == j[1:0]};
        if (dispatch && pick_index == j[1:0]) begin
          job_window_reg[j] <= job_window_reg[j] + 7'd1;
          next_first_reg[j] <= step_first;
          next_start_reg[j] <= step_start;
          next_last_reg[j] <= step_last;
          next_words_reg[j] <= {1'b0, step_last[15:5]} + 1'b1;
          next_cycles_reg[j] <= step_last - step_first + 16'd1 + {9'd0, job_length_reg[j]} +
              ESTIMATE_PAD;
          cur_pending_reg[j] <= (job_window_reg[j] == 7'd0) ? STEPS_FIRST : STEPS_NEXT;
        end else if (cur_pending_reg[j] != 3'd0) begin
          cur_pending_reg[j] <= cur_pending_reg[j] - 3'd1;
          if (!cur_parity_reg[j]) begin
            cur_sys_index_reg[j] <= cur_sys_index_reg[j] + THIRD_BITS;
            cur_position_reg[j]  <= cursor_position_next[j];
          end
          if (cur_third_reg[j] == THIRD_LAST) begin
            cur_third_reg[j]     <= 2'd0;
            cur_parity_reg[j]    <= cursor_parity_next[j];
            cur_sys_count_reg[j] <= cursor_sys_count_next[j];
            cur_par_count_reg[j] <= cursor_par_count_next[j];
            cur_run_reg[j]       <= cursor_run_next[j];
          end else begin
            cur_third_reg[j] <= cur_third_reg[j] + 2'd1;
          end
        end
      end
    end
  end

  // Hand the window to the free engine
  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      eng_start_reg <= {ENGINES{1'b0}};
    end else begin
      eng_start_reg <= {ENGINES{1'b0}};
      if (dispatch) begin
        eng_start_reg[free_engine] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (dispatch) begin
      desc_slot_reg         <= job_slot_reg[pick_index];
      desc_first_reg        <= next_first_reg[pick_index];
      desc_start_reg        <= next_start_reg[pick_index];
      desc_last_reg         <= next_last_reg[pick_index];
      desc_first_window_reg <= (job_window_reg[pick_index] == 7'd0);
      desc_last_window_reg  <= (job_window_reg[pick_index] == job_last_reg[pick_index]);
      desc_job_first_reg    <= job_first_reg[pick_index];
      desc_bind_reg         <= job_bind_reg[pick_index];
      desc_offset_reg       <= {cur_third_reg[pick_index], 7'd0};
      desc_parity_reg       <= cur_parity_reg[pick_index];
      desc_sys_count_reg    <= cur_sys_count_reg[pick_index];
      desc_par_count_reg    <= cur_par_count_reg[pick_index];
      desc_run_reg          <= cur_run_reg[pick_index];
      desc_sys_index_reg    <= cur_sys_index_reg[pick_index];
      desc_position_reg     <= cur_position_reg[pick_index];
    end
  end

  // Track which job and window each engine holds
  always @(posedge clk) begin : engine_track
    integer k;

    if (!rst_n || dp_flush) begin
      eng_active_reg <= {ENGINES{1'b0}};
    end else begin
      for (k = 0; k < ENGINES; k = k + 1) begin
        if (dispatch && free_engine == k[`WP_ENG_W-1:0]) begin
          eng_active_reg[k] <= 1'b1;
        end else if (eng_done[k] || (eng_discard[k] && !eng_busy[k] && !eng_start_reg[k])) begin
          eng_active_reg[k] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin : engine_binding
    integer k;

    for (k = 0; k < ENGINES; k = k + 1) begin
      if (dispatch && free_engine == k[`WP_ENG_W-1:0]) begin
        eng_job_reg[k]    <= pick_index;
        eng_window_reg[k] <= job_window_reg[pick_index];
      end
    end
  end

  // Route each seam state to the engine of the window before it
  reg [ENGINES-1:0] seam_hit;
  reg [        3:0] seam_value[0:ENGINES-1];

  always @* begin : seam_route
    integer j;
    integer k;

    for (k = 0; k < ENGINES; k = k + 1) begin
      seam_hit[k]   = 1'b0;
      seam_value[k] = 4'd0;
      for (j = 0; j < ENGINES; j = j + 1) begin
        if (eng_seam_valid[j] && eng_active_reg[j] && eng_active_reg[k] &&
            eng_job_reg[j] == eng_job_reg[k] && eng_window_reg[j] == eng_window_reg[k] + 7'd1) begin
          seam_hit[k]   = 1'b1;
          seam_value[k] = seam_value[k] | eng_seam_state[4*j+:4];
        end
      end
    end
  end

  always @(posedge clk) begin : seam_valid_track
    integer k;

    if (!rst_n || dp_flush) begin
      eng_seam_valid_reg <= {ENGINES{1'b0}};
    end else begin
      for (k = 0; k < ENGINES; k = k + 1) begin
        if (dispatch && free_engine == k[`WP_ENG_W-1:0]) begin
          eng_seam_valid_reg[k] <= 1'b0;
        end else if (seam_hit[k]) begin
          eng_seam_valid_reg[k] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : seam_state_track
    integer k;

    for (k = 0; k < ENGINES; k = k + 1) begin
      if (seam_hit[k]) begin
        eng_seam_state_reg[k] <= seam_value[k];
      end
    end
  end

  // Cancel requests
  reg cancel_job_left;

  always @* begin : cancel_search
    integer j;

    cancel_job_left = 1'b0;
    for (j = 0; j < JOBS; j = j + 1) begin
      if (job_valid_reg[j] && job_slot_reg[j] == cancel_slot_reg) begin
        cancel_job_left = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      cancel_pending_reg <= 1'b0;
      cancel_done_reg    <= 1'b0;
    end else begin
      cancel_done_reg <= 1'b0;
      if (det_cancel && !cancel_pending_reg) begin
        cancel_pending_reg <= 1'b1;
        cancel_slot_reg    <= det_cancel_slot;
      end else if (cancel_pending_reg && !cancel_job_left) begin
        cancel_pending_reg <= 1'b0;
        cancel_done_reg    <= 1'b1;
      end
    end
  end

  assign det_cancel_done = cancel_done_reg;

  // Report finished jobs
  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= report_any;
      if (report_any) begin
        done_slot_reg <= job_slot_reg[report_index];
      end
    end
  end

  assign job_done_valid = done_valid_reg;
  assign job_done_slot  = done_slot_reg;

  // Count low-reliability LLRs
  reg [3:0] lowrel_sum;

  always @* begin : lowrel_count
    integer k;

    lowrel_sum = 4'd0;
    for (k = 0; k < ENGINES; k = k + 1) begin
      lowrel_sum = lowrel_sum + {3'd0, eng_lowrel[k]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      lowrel_reg <= 4'd0;
    end else begin
      lowrel_reg <= lowrel_sum;
    end
  end

  assign det_lowrel_inc = lowrel_reg;

  // Branch-enable tables
  wire [             ENGINES-1:0] table_enable;
  wire [             ENGINES-1:0] table_bank;
  wire [ENGINES*`WP_BT_POS_W-1:0] table_position;
  wire [    ENGINES*2*STATES-1:0] table_data;

  wp_branch_table #(
      .PORTS(ENGINES)
  ) u_branch_table (
      .clk         (clk),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr_sel  (tbl_wr_sel),
      .tbl_wr_bank (tbl_wr_bank),
      .tbl_wr_addr (tbl_wr_addr),
      .tbl_wr_data (tbl_wr_data),
      .rd_enable   (table_enable),
      .rd_bank     (table_bank),
      .rd_position (table_position),
      .rd_data     (table_data)
  );

  // Engines
  generate
    for (e = 0; e < ENGINES; e = e + 1) begin : g_engine
      assign eng_discard[e] = eng_active_reg[e] && job_cancel_reg[eng_job_reg[e]];

      wp_sova u_sova (
          .clk               (clk),
          .rst_n             (rst_n),
          .dp_flush          (dp_flush),
          .discard           (eng_discard[e]),
          .s_start           (eng_start_reg[e]),
          .s_slot            (desc_slot_reg),
          .s_first_step      (desc_first_reg),
          .s_out_start       (desc_start_reg),
          .s_last_step       (desc_last_reg),
          .s_first_window    (desc_first_window_reg),
          .s_last_window     (desc_last_window_reg),
          .s_job_first       (desc_job_first_reg),
          .s_bind            (desc_bind_reg),
          .s_cursor_offset   (desc_offset_reg),
          .s_cursor_parity   (desc_parity_reg),
          .s_cursor_sys_count(desc_sys_count_reg),
          .s_cursor_par_count(desc_par_count_reg),
          .s_cursor_run      (desc_run_reg),
          .s_cursor_sys_index(desc_sys_index_reg),
          .s_cursor_position (desc_position_reg),
          .m_busy            (eng_busy[e]),
          .m_done            (eng_done[e]),
          .m_seam_valid      (eng_seam_valid[e]),
          .m_seam_state      (eng_seam_state[4*e+:4]),
          .s_seam_valid      (eng_seam_valid_reg[e]),
          .s_seam_state      (eng_seam_state_reg[e]),
          .m_conflict        (eng_conflict[e]),
          .m_table_enable    (table_enable[e]),
          .m_table_bank      (table_bank[e]),
          .m_table_position  (table_position[e*`WP_BT_POS_W+:`WP_BT_POS_W]),
          .s_table_data      (table_data[e*2*STATES+:2*STATES]),
          .m_rd_valid        (drd_valid[e]),
          .s_rd_ready        (drd_ready[e]),
          .m_rd_slot         (drd_slot[e*`WP_SLOT_W+:`WP_SLOT_W]),
          .m_rd_word         (drd_word[e*`WP_WORD_IDX_W+:`WP_WORD_IDX_W]),
          .s_rsp_valid       (drd_rsp_valid[e]),
          .s_rsp_data        (drd_rsp_data[e*`WP_DWORD_W+:`WP_DWORD_W]),
          .m_wr_valid        (dwr_valid[e]),
          .s_wr_ready        (dwr_ready[e]),
          .m_wr_slot         (dwr_slot[e*`WP_SLOT_W+:`WP_SLOT_W]),
          .m_wr_word         (dwr_word[e*`WP_WORD_IDX_W+:`WP_WORD_IDX_W]),
          .m_wr_data         (dwr_data[e*`WP_LWORD_W+:`WP_LWORD_W]),
          .m_lowrel          (eng_lowrel[e])
      );
    end
  endgenerate

endmodule
