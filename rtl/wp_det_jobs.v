// Detector job table
`include "wp_defs.vh"

module wp_det_jobs (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    dp_flush,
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
    input  wire [                   `WP_SLOTS-1:0] slot_writing,
    input  wire                                    engine_free,
    input  wire [                            15:0] finishing_count,
    output wire                                    dispatch,
    output wire [                             1:0] dispatch_job,
    output wire [                             6:0] dispatch_window,
    output wire [                             3:0] job_cancel,
    output wire [                  `WP_SLOT_W-1:0] desc_slot,
    output wire [                            15:0] desc_first,
    output wire [                            15:0] desc_start,
    output wire [                            15:0] desc_last,
    output wire                                    desc_first_window,
    output wire                                    desc_last_window,
    output wire                                    desc_carried,
    output wire                                    desc_end_given,
    output wire                                    desc_job_first,
    output wire [                  `WP_BIND_W-1:0] desc_bind,
    output wire [                             8:0] desc_offset,
    output wire                                    desc_parity,
    output wire [                    `WP_NB_W-1:0] desc_sys_count,
    output wire [                    `WP_MB_W-1:0] desc_par_count,
    output wire [                `WP_B_PPER_W-1:0] desc_run,
    output wire [                            15:0] desc_sys_index,
    output wire [                `WP_BT_POS_W-1:0] desc_position
);

  localparam integer JOBS = 4;
  localparam integer WORD_W = `WP_WORD_IDX_W + 1;
  localparam [15:0] WINDOW_STRIDE = 16'd512;
  localparam [15:0] WINDOW_SPAN = 16'd511;
  localparam [15:0] WARMUP = 16'd32;
  localparam [15:0] ESTIMATE_PAD = 16'd64;
  localparam [1:0] THIRD_LAST = 2'd2;
  localparam [15:0] THIRD_BITS = 16'd128;
  localparam [6:0] LENGTH_MIN = `WP_PMEM_MIN;
  localparam [6:0] LENGTH_MAX = `WP_PMEM_MAX;
  localparam [`WP_TU_SEQ_W-1:0] SEQ_LOW_MASK = {1'b0, {(`WP_TU_SEQ_W - 1) {1'b1}}};
  localparam [2:0] STEPS_FIRST = 3'd3;
  localparam [2:0] STEPS_NEXT = 3'd4;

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
  reg [        JOBS-1:0] job_valid_reg;
  reg [        JOBS-1:0] job_cancel_reg;
  reg [        JOBS-1:0] job_first_reg;
  reg [  `WP_SLOT_W-1:0] job_slot_reg       [0:JOBS-1];
  reg [`WP_TU_SEQ_W-1:0] job_seq_reg        [0:JOBS-1];
  reg [  `WP_BIND_W-1:0] job_bind_reg       [0:JOBS-1];
  reg [             6:0] job_window_reg     [0:JOBS-1];
  reg [             6:0] job_last_reg       [0:JOBS-1];
  reg [            15:0] job_end_reg        [0:JOBS-1];
  reg [             6:0] job_length_reg     [0:JOBS-1];
  reg [             3:0] job_running_reg    [0:JOBS-1];

  // Next window of each job
  reg [            15:0] next_first_reg     [0:JOBS-1];
  reg [            15:0] next_start_reg     [0:JOBS-1];
  reg [            15:0] next_last_reg      [0:JOBS-1];
  reg [      WORD_W-1:0] next_words_reg     [0:JOBS-1];
  reg [            15:0] next_cycles_reg    [0:JOBS-1];

  // Layout cursor of each job
  reg [             1:0] cur_third_reg      [0:JOBS-1];
  reg [        JOBS-1:0] cur_parity_reg;
  reg [    `WP_NB_W-1:0] cur_sys_count_reg  [0:JOBS-1];
  reg [    `WP_MB_W-1:0] cur_par_count_reg  [0:JOBS-1];
  reg [`WP_B_PPER_W-1:0] cur_run_reg        [0:JOBS-1];
  reg [            15:0] cur_sys_index_reg  [0:JOBS-1];
  reg [`WP_BT_POS_W-1:0] cur_position_reg   [0:JOBS-1];
  reg [             2:0] cur_pending_reg    [0:JOBS-1];

  // Cancel and done reporting
  reg                    cancel_pending_reg;
  reg [  `WP_SLOT_W-1:0] cancel_slot_reg;
  reg                    cancel_done_reg;
  reg                    done_valid_reg;
  reg [  `WP_SLOT_W-1:0] done_slot_reg;

  // Age order of the jobs, one row per job
  reg [   JOBS*JOBS-1:0] older_reg;
  reg [   JOBS*JOBS-1:0] arrival_reg;
  reg [   JOBS*JOBS-1:0] seq_older;
  reg                    seq_circular;

  // Order the live jobs by sequence number, the lower entry first on a tie
  // or at a distance of exactly half the sequence space
  always @* begin : sequence_order
    integer j;
    integer k;
    reg [`WP_TU_SEQ_W-1:0] ahead;

    for (j = 0; j < JOBS; j = j + 1) begin
      for (k = 0; k < JOBS; k = k + 1) begin
        ahead = job_seq_reg[k] - job_seq_reg[j];
        seq_older[j*JOBS+k] = (j == k) ||
            ((ahead != {`WP_TU_SEQ_W{1'b0}}) && !ahead[`WP_TU_SEQ_W-1]) ||
            (((ahead & SEQ_LOW_MASK) == {`WP_TU_SEQ_W{1'b0}}) && (j < k));
      end
    end
  end

  // Find a circle of three live jobs in the sequence order
  always @* begin : circle_search
    integer a;
    integer b;
    integer c;

    seq_circular = 1'b0;
    for (a = 0; a < JOBS; a = a + 1) begin
      for (b = 0; b < JOBS; b = b + 1) begin
        for (c = 0; c < JOBS; c = c + 1) begin
          if ((a != b) && (b != c) && (a != c) && job_valid_reg[a] && job_valid_reg[b] &&
              job_valid_reg[c] && seq_older[a*JOBS+b] && seq_older[b*JOBS+c] &&
              seq_older[c*JOBS+a]) begin
            seq_circular = 1'b1;
          end
        end
      end
    end
  end

  // Take the sequence order while it is a total order of the live jobs, and
  // the order of acceptance once they spread over more than half the sequence
  // space, where the sequence numbers alone can go round in a circle. The
  // order is registered, because a job takes part in no pick or report in the
  // cycle after its acceptance, when its row is still stale.
  always @(posedge clk) begin
    older_reg <= seq_circular ? arrival_reg : seq_older;
  end

  // Prepared window after next, start tests
  reg [  JOBS-1:0] fresh_reg;
  reg [  JOBS-1:0] words_ok_reg;
  reg [  JOBS-1:0] cycles_ok_reg;
  reg [      15:0] prep_first_reg [0:JOBS-1];
  reg [      15:0] prep_start_reg [0:JOBS-1];
  reg [      15:0] prep_last_reg  [0:JOBS-1];
  reg [WORD_W-1:0] prep_words_reg [0:JOBS-1];
  reg [      15:0] prep_cycles_reg[0:JOBS-1];

  // Accept a job into a free entry
  reg [  JOBS-1:0] slot_taken;
  reg [  JOBS-1:0] free_entry;
  reg [       1:0] free_index;
  reg              free_any;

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

  // Take no job for a slot that still has a word on its way to the buffer
  assign job_ready = rst_n && !dp_flush && free_any && !(|slot_taken) &&
      !(cancel_pending_reg && cancel_slot_reg == job_slot) && !slot_writing[job_slot];

  wire job_fire = job_valid && job_ready;

  // Rank an accepted job behind every job already held
  always @(posedge clk) begin : arrival_order
    integer j;
    integer k;

    for (j = 0; j < JOBS; j = j + 1) begin
      for (k = 0; k < JOBS; k = k + 1) begin
        if (!rst_n) begin
          arrival_reg[j*JOBS+k] <= (j == k);
        end else if (job_fire && free_index == j[1:0]) begin
          arrival_reg[j*JOBS+k] <= (j == k);
        end else if (job_fire && free_index == k[1:0]) begin
          arrival_reg[j*JOBS+k] <= 1'b1;
        end
      end
    end
  end

  // Codeword geometry of the offered job
  wire [`WP_NB_W-1:0] offer_nb = job_bind[`WP_B_NB_LSB+:`WP_NB_W];
  wire [15:0] offer_end = {1'b0, offer_nb, 8'd0} + {2'b0, offer_nb, 7'd0} - 16'd1;
  wire [6:0] offer_pmem = job_bind[`WP_B_PMEM_LSB+:7];
  wire [6:0] offer_length = (offer_pmem < LENGTH_MIN) ? LENGTH_MIN :
      (offer_pmem > LENGTH_MAX) ? LENGTH_MAX : offer_pmem;
  wire [15:0] offer_last = (offer_end < WINDOW_SPAN) ? offer_end : WINDOW_SPAN;

  // Pick the oldest job of a set, the lowest entry on a tie
  function automatic [2:0] oldest_job;
    input [JOBS-1:0] mask;
    input [JOBS*JOBS-1:0] order;
    integer j;
    begin
      oldest_job = 3'b000;
      for (j = JOBS - 1; j >= 0; j = j - 1) begin
        if (mask[j] && ((order[j*JOBS+:JOBS] | ~mask) == {JOBS{1'b1}})) begin
          oldest_job = {1'b1, j[1:0]};
        end
      end
    end
  endfunction

  // Find the oldest job with a window that may start
  reg [JOBS-1:0] eligible;

  always @* begin : window_eligible
    integer j;

    for (j = 0; j < JOBS; j = j + 1) begin
      eligible[j] = job_valid_reg[j] && !job_cancel_reg[j] && !fresh_reg[j] &&
          (job_window_reg[j] <= job_last_reg[j]) && (cur_pending_reg[j] == 3'd0) &&
          words_ok_reg[j] && (!res_active || (job_slot_reg[j] == res_slot) || cycles_ok_reg[j]) &&
          !(cancel_pending_reg && (job_slot_reg[j] == cancel_slot_reg));
    end
  end

  wire [2:0] window_pick = oldest_job(eligible, older_reg);
  wire pick_any = window_pick[2];
  wire [1:0] pick_index = window_pick[1:0];

  assign dispatch = pick_any && engine_free && !dp_flush;
  assign dispatch_job = pick_index;
  assign dispatch_window = job_window_reg[pick_index];
  assign job_cancel = job_cancel_reg;

  // Windows that finish per job
  wire [3:0] finishing[0:JOBS-1];

  genvar f;
  generate
    for (f = 0; f < JOBS; f = f + 1) begin : g_finishing
      assign finishing[f] = finishing_count[4*f+:4];
    end
  endgenerate

  // Prepare each job's window after next from its own entry
  genvar p;
  generate
    for (p = 0; p < JOBS; p = p + 1) begin : g_prepare
      wire [15:0] step_start = next_start_reg[p] + WINDOW_STRIDE;
      wire [15:0] step_span_end = step_start + WINDOW_SPAN;
      wire step_short = (job_end_reg[p] < step_span_end);
      wire [15:0] step_last = step_short ? job_end_reg[p] : step_span_end;
      wire [15:0] step_span = step_short ? job_end_reg[p] - step_start : WINDOW_SPAN;

      always @(posedge clk) begin
        prep_start_reg[p] <= step_start;
        prep_first_reg[p] <= step_start - WARMUP;
        prep_last_reg[p] <= step_last;
        prep_words_reg[p] <= {1'b0, step_last[15:5]} + 1'b1;
        prep_cycles_reg[p] <= step_span + WARMUP + 16'd1 + {9'd0, job_length_reg[p]} + ESTIMATE_PAD;
      end
    end
  endgenerate

  // Test word counts and the reservation one cycle ahead
  always @(posedge clk) begin : start_tests
    integer j;

    for (j = 0; j < JOBS; j = j + 1) begin
      words_ok_reg[j]  <= (slot_words[job_slot_reg[j]*WORD_W+:WORD_W] >= next_words_reg[j]);
      cycles_ok_reg[j] <= (next_cycles_reg[j] < res_cycles);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      fresh_reg <= {JOBS{1'b0}};
    end else begin
      fresh_reg <= {JOBS{job_fire}} & (4'b0001 << free_index);
    end
  end

  // Jobs that have finished or drained after a cancel
  // A job ends only once every LLR word of its slot has been written, so the
  // decoder's load of the slot and the next sector in it never meet a late word.
  reg [JOBS-1:0] complete;
  reg [JOBS-1:0] drained;

  always @* begin : report_ready
    integer j;

    for (j = 0; j < JOBS; j = j + 1) begin
      complete[j] = job_valid_reg[j] && !job_cancel_reg[j] &&
          (job_window_reg[j] > job_last_reg[j]) && (job_running_reg[j] == 4'd0) &&
          !slot_writing[job_slot_reg[j]] &&
          !(cancel_pending_reg && (job_slot_reg[j] == cancel_slot_reg));
      drained[j] = job_valid_reg[j] && job_cancel_reg[j] && (job_running_reg[j] == 4'd0) &&
          !slot_writing[job_slot_reg[j]];
    end
  end

  wire [2:0] report_pick = oldest_job(complete, older_reg);
  wire report_any = report_pick[2];
  wire [1:0] report_index = report_pick[1:0];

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

  // Reset every entry field but the binding record
  // A netlist does not hide the unknown fields of a free entry behind its valid
  // bit as the RTL does, and a field can stay unknown there even after an
  // acceptance loads it with a constant, so the pick and report logic would
  // read unknown values.
  always @(posedge clk) begin : entry_fields
    integer j;

    for (j = 0; j < JOBS; j = j + 1) begin
      if (!rst_n) begin
        job_slot_reg[j]    <= {`WP_SLOT_W{1'b0}};
        job_seq_reg[j]     <= {`WP_TU_SEQ_W{1'b0}};
        job_first_reg[j]   <= 1'b0;
        job_window_reg[j]  <= 7'd0;
        job_last_reg[j]    <= 7'd0;
        job_end_reg[j]     <= 16'd0;
        job_length_reg[j]  <= 7'd0;
        job_running_reg[j] <= 4'd0;

        next_first_reg[j]  <= 16'd0;
        next_start_reg[j]  <= 16'd0;
        next_last_reg[j]   <= 16'd0;
        next_words_reg[j]  <= {WORD_W{1'b0}};
        next_cycles_reg[j] <= 16'd0;

        cur_third_reg[j]     <= 2'd0;
        cur_parity_reg[j]    <= 1'b0;
        cur_sys_count_reg[j] <= {`WP_NB_W{1'b0}};
        cur_par_count_reg[j] <= {`WP_MB_W{1'b0}};
        cur_run_reg[j]       <= {`WP_B_PPER_W{1'b0}};
        cur_sys_index_reg[j] <= 16'd0;
        cur_position_reg[j]  <= {`WP_BT_POS_W{1'b0}};
        cur_pending_reg[j]   <= 3'd0;
      end else if (job_fire && free_index == j[1:0]) begin
        job_slot_reg[j]      <= job_slot;
        job_seq_reg[j]       <= job_seq;
        job_first_reg[j]     <= job_first;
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
          job_window_reg[j]  <= job_window_reg[j] + 7'd1;
          next_first_reg[j]  <= prep_first_reg[j];
          next_start_reg[j]  <= prep_start_reg[j];
          next_last_reg[j]   <= prep_last_reg[j];
          next_words_reg[j]  <= prep_words_reg[j];
          next_cycles_reg[j] <= prep_cycles_reg[j];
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

  // Binding record of each entry
  always @(posedge clk) begin : entry_binding
    integer j;

    for (j = 0; j < JOBS; j = j + 1) begin
      if (job_fire && free_index == j[1:0]) begin
        job_bind_reg[j] <= job_bind;
      end
    end
  end

  // Carried windows of a later pass, one in every group of eight
  wire [6:0] pick_window = job_window_reg[pick_index];
  wire [`WP_CARRY_GROUP_W-1:0] pick_following = pick_window[`WP_CARRY_GROUP_W-1:0] + 1'b1;
  wire pick_later = !job_first_reg[pick_index];
  wire pick_carried = pick_later && (pick_window != 7'd0) &&
      (pick_window[`WP_CARRY_GROUP_W-1:0] == {`WP_CARRY_GROUP_W{1'b0}});
  wire pick_before_carried = pick_later &&
      (pick_following == {`WP_CARRY_GROUP_W{1'b0}});

  // Describe the dispatched window
  reg [  `WP_SLOT_W-1:0] desc_slot_reg;
  reg [            15:0] desc_first_reg;
  reg [            15:0] desc_start_reg;
  reg [            15:0] desc_last_reg;
  reg                    desc_first_window_reg;
  reg                    desc_last_window_reg;
  reg                    desc_carried_reg;
  reg                    desc_end_given_reg;
  reg                    desc_job_first_reg;
  reg [  `WP_BIND_W-1:0] desc_bind_reg;
  reg [             8:0] desc_offset_reg;
  reg                    desc_parity_reg;
  reg [    `WP_NB_W-1:0] desc_sys_count_reg;
  reg [    `WP_MB_W-1:0] desc_par_count_reg;
  reg [`WP_B_PPER_W-1:0] desc_run_reg;
  reg [            15:0] desc_sys_index_reg;
  reg [`WP_BT_POS_W-1:0] desc_position_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_slot_reg         <= {`WP_SLOT_W{1'b0}};
      desc_first_reg        <= 16'd0;
      desc_start_reg        <= 16'd0;
      desc_last_reg         <= 16'd0;
      desc_first_window_reg <= 1'b0;
      desc_last_window_reg  <= 1'b0;
      desc_carried_reg      <= 1'b0;
      desc_end_given_reg    <= 1'b0;
      desc_job_first_reg    <= 1'b0;
      desc_bind_reg         <= {`WP_BIND_W{1'b0}};
      desc_offset_reg       <= 9'd0;
      desc_parity_reg       <= 1'b0;
      desc_sys_count_reg    <= {`WP_NB_W{1'b0}};
      desc_par_count_reg    <= {`WP_MB_W{1'b0}};
      desc_run_reg          <= {`WP_B_PPER_W{1'b0}};
      desc_sys_index_reg    <= 16'd0;
      desc_position_reg     <= {`WP_BT_POS_W{1'b0}};
    end else if (dispatch) begin
      desc_slot_reg         <= job_slot_reg[pick_index];
      desc_first_reg        <= next_first_reg[pick_index];
      desc_start_reg        <= next_start_reg[pick_index];
      desc_last_reg         <= next_last_reg[pick_index];
      desc_first_window_reg <= (job_window_reg[pick_index] == 7'd0);
      desc_last_window_reg  <= (job_window_reg[pick_index] == job_last_reg[pick_index]);
      desc_carried_reg      <= pick_carried;
      desc_end_given_reg    <= (job_window_reg[pick_index] != job_last_reg[pick_index]) &&
          !pick_before_carried;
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
      cancel_slot_reg    <= {`WP_SLOT_W{1'b0}};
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
      done_slot_reg  <= {`WP_SLOT_W{1'b0}};
    end else begin
      done_valid_reg <= report_any;
      if (report_any) begin
        done_slot_reg <= job_slot_reg[report_index];
      end
    end
  end

  assign job_done_valid = done_valid_reg;
  assign job_done_slot = done_slot_reg;

  assign desc_slot = desc_slot_reg;
  assign desc_first = desc_first_reg;
  assign desc_start = desc_start_reg;
  assign desc_last = desc_last_reg;
  assign desc_first_window = desc_first_window_reg;
  assign desc_last_window = desc_last_window_reg;
  assign desc_carried = desc_carried_reg;
  assign desc_end_given = desc_end_given_reg;
  assign desc_job_first = desc_job_first_reg;
  assign desc_bind = desc_bind_reg;
  assign desc_offset = desc_offset_reg;
  assign desc_parity = desc_parity_reg;
  assign desc_sys_count = desc_sys_count_reg;
  assign desc_par_count = desc_par_count_reg;
  assign desc_run = desc_run_reg;
  assign desc_sys_index = desc_sys_index_reg;
  assign desc_position = desc_position_reg;

endmodule
