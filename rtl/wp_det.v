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

  genvar e;

  // Engine bookkeeping
  reg  [  ENGINES-1:0] eng_active_reg;
  reg  [  ENGINES-1:0] eng_start_reg;
  reg  [          1:0] eng_job_reg        [0:ENGINES-1];
  reg  [          6:0] eng_window_reg     [0:ENGINES-1];
  reg  [  ENGINES-1:0] eng_seam_valid_reg;
  reg  [          3:0] eng_seam_state_reg [0:ENGINES-1];
  wire [  ENGINES-1:0] eng_busy;
  wire [  ENGINES-1:0] eng_done;
  wire [  ENGINES-1:0] eng_seam_valid;
  wire [4*ENGINES-1:0] eng_seam_state;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only
  wire [  ENGINES-1:0] eng_conflict;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  ENGINES-1:0] eng_lowrel;
  wire [  ENGINES-1:0] eng_end_valid;
  wire [4*ENGINES-1:0] eng_end_state;
  reg  [  ENGINES-1:0] eng_carry_valid_reg;
  reg  [          3:0] eng_carry_state_reg[0:ENGINES-1];
  wire [  ENGINES-1:0] eng_discard;

  // Find a free engine
  reg  [  ENGINES-1:0] engine_free;
  reg  [`WP_ENG_W-1:0] free_engine;
  reg                  free_engine_any;

  always @* begin : engine_search
    integer k;

    // Reuse an engine in the cycle it reports done, which it does only once idle
    engine_free     = (~eng_active_reg | eng_done) & ~eng_busy & ~eng_start_reg;
    free_engine_any = 1'b0;
    free_engine     = {`WP_ENG_W{1'b0}};
    for (k = ENGINES - 1; k >= 0; k = k - 1) begin
      if (engine_free[k]) begin
        free_engine_any = 1'b1;
        free_engine     = k[`WP_ENG_W-1:0];
      end
    end
  end

  // Count windows that finish per job
  reg [3:0] finishing[0:JOBS-1];
  reg [15:0] finishing_count;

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
      finishing_count[4*j+:4] = finishing[j];
    end
  end

  // Follow each engine's last LLR word until the buffer has written it
  // The buffer raises the write ready again only in the cycle in which it
  // writes the waiting word. A flush leaves these flags alone, because it does
  // not reach a word already in the buffer.
  reg [   ENGINES-1:0] wr_open_reg;
  reg [`WP_SLOT_W-1:0] wr_slot_reg [0:ENGINES-1];
  reg [ `WP_SLOTS-1:0] slot_writing;

  always @(posedge clk) begin : write_track
    integer k;

    for (k = 0; k < ENGINES; k = k + 1) begin
      if (!rst_n) begin
        wr_open_reg[k] <= 1'b0;
        wr_slot_reg[k] <= {`WP_SLOT_W{1'b0}};
      end else if (dwr_valid[k] && dwr_ready[k]) begin
        wr_open_reg[k] <= 1'b1;
        wr_slot_reg[k] <= dwr_slot[k*`WP_SLOT_W+:`WP_SLOT_W];
      end else if (dwr_ready[k]) begin
        wr_open_reg[k] <= 1'b0;
      end
    end
  end

  // Mark the slots with a word not yet written
  always @* begin : write_slots
    integer k;
    integer s;

    for (s = 0; s < `WP_SLOTS; s = s + 1) begin
      slot_writing[s] = 1'b0;
      for (k = 0; k < ENGINES; k = k + 1) begin
        if (wr_open_reg[k] && wr_slot_reg[k] == s[`WP_SLOT_W-1:0]) begin
          slot_writing[s] = 1'b1;
        end
      end
    end
  end

  // Job table and window dispatch
  wire                    dispatch;
  wire [             1:0] dispatch_job;
  wire [             6:0] dispatch_window;
  wire [        JOBS-1:0] job_cancel;
  wire [  `WP_SLOT_W-1:0] desc_slot;
  wire [            15:0] desc_first;
  wire [            15:0] desc_start;
  wire [            15:0] desc_last;
  wire                    desc_first_window;
  wire                    desc_last_window;
  wire                    desc_carried;
  wire                    desc_end_given;
  wire                    desc_job_first;
  wire [  `WP_BIND_W-1:0] desc_bind;
  wire [             8:0] desc_offset;
  wire                    desc_parity;
  wire [    `WP_NB_W-1:0] desc_sys_count;
  wire [    `WP_MB_W-1:0] desc_par_count;
  wire [`WP_B_PPER_W-1:0] desc_run;
  wire [            15:0] desc_sys_index;
  wire [`WP_BT_POS_W-1:0] desc_position;

  wp_det_jobs u_jobs (
      .clk              (clk),
      .rst_n            (rst_n),
      .dp_flush         (dp_flush),
      .job_valid        (job_valid),
      .job_ready        (job_ready),
      .job_slot         (job_slot),
      .job_seq          (job_seq),
      .job_first        (job_first),
      .job_bind         (job_bind),
      .slot_words       (slot_words),
      .res_active       (res_active),
      .res_slot         (res_slot),
      .res_cycles       (res_cycles),
      .det_cancel       (det_cancel),
      .det_cancel_slot  (det_cancel_slot),
      .det_cancel_done  (det_cancel_done),
      .job_done_valid   (job_done_valid),
      .job_done_slot    (job_done_slot),
      .slot_writing     (slot_writing),
      .engine_free      (free_engine_any),
      .finishing_count  (finishing_count),
      .dispatch         (dispatch),
      .dispatch_job     (dispatch_job),
      .dispatch_window  (dispatch_window),
      .job_cancel       (job_cancel),
      .desc_slot        (desc_slot),
      .desc_first       (desc_first),
      .desc_start       (desc_start),
      .desc_last        (desc_last),
      .desc_first_window(desc_first_window),
      .desc_last_window (desc_last_window),
      .desc_carried     (desc_carried),
      .desc_end_given   (desc_end_given),
      .desc_job_first   (desc_job_first),
      .desc_bind        (desc_bind),
      .desc_offset      (desc_offset),
      .desc_parity      (desc_parity),
      .desc_sys_count   (desc_sys_count),
      .desc_par_count   (desc_par_count),
      .desc_run         (desc_run),
      .desc_sys_index   (desc_sys_index),
      .desc_position    (desc_position)
  );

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

  // Reset the job and window of every engine, because a netlist does not hide
  // the fields of an idle engine behind eng_active_reg as the RTL does
  always @(posedge clk) begin : engine_binding
    integer k;

    for (k = 0; k < ENGINES; k = k + 1) begin
      if (!rst_n) begin
        eng_job_reg[k]    <= 2'd0;
        eng_window_reg[k] <= 7'd0;
      end else if (dispatch && free_engine == k[`WP_ENG_W-1:0]) begin
        eng_job_reg[k]    <= dispatch_job;
        eng_window_reg[k] <= dispatch_window;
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
      if (!rst_n) begin
        eng_seam_state_reg[k] <= 4'd0;
      end else if (seam_hit[k]) begin
        eng_seam_state_reg[k] <= seam_value[k];
      end
    end
  end

  // Keep each job's free end state for its carried window
  reg  [JOBS-1:0] carry_valid_reg;
  reg  [     6:0] carry_window_reg[0:JOBS-1];
  reg  [     3:0] carry_state_reg [0:JOBS-1];

  always @(posedge clk) begin : carry_store
    integer j;
    integer k;

    if (!rst_n || dp_flush) begin
      carry_valid_reg <= {JOBS{1'b0}};
    end else begin
      for (j = 0; j < JOBS; j = j + 1) begin
        if (dispatch && dispatch_job == j[1:0] && dispatch_window == 7'd0) begin
          carry_valid_reg[j] <= 1'b0;
        end
        for (k = 0; k < ENGINES; k = k + 1) begin
          if (eng_end_valid[k] && eng_active_reg[k] && eng_job_reg[k] == j[1:0]) begin
            carry_valid_reg[j] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin : carry_fields
    integer j;
    integer k;

    for (j = 0; j < JOBS; j = j + 1) begin
      if (!rst_n) begin
        carry_window_reg[j] <= 7'd0;
        carry_state_reg[j]  <= 4'd0;
      end else begin
        for (k = 0; k < ENGINES; k = k + 1) begin
          if (eng_end_valid[k] && eng_active_reg[k] && eng_job_reg[k] == j[1:0]) begin
            carry_window_reg[j] <= eng_window_reg[k];
            carry_state_reg[j]  <= eng_end_state[4*k+:4];
          end
        end
      end
    end
  end

  // Give each carried window the end state of the window before it
  always @(posedge clk) begin : carry_route
    integer k;

    if (!rst_n || dp_flush) begin
      eng_carry_valid_reg <= {ENGINES{1'b0}};
    end else begin
      for (k = 0; k < ENGINES; k = k + 1) begin
        if (dispatch && free_engine == k[`WP_ENG_W-1:0]) begin
          eng_carry_valid_reg[k] <= 1'b0;
        end else if (eng_active_reg[k] && carry_valid_reg[eng_job_reg[k]] &&
                     carry_window_reg[eng_job_reg[k]] + 7'd1 == eng_window_reg[k]) begin
          eng_carry_valid_reg[k] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : carry_state_track
    integer k;

    for (k = 0; k < ENGINES; k = k + 1) begin
      if (!rst_n) begin
        eng_carry_state_reg[k] <= 4'd0;
      end else if (!eng_carry_valid_reg[k]) begin
        eng_carry_state_reg[k] <= carry_state_reg[eng_job_reg[k]];
      end
    end
  end

  // Count low-reliability LLRs
  reg [3:0] lowrel_reg;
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
      assign eng_discard[e] = eng_active_reg[e] && job_cancel[eng_job_reg[e]];

      wp_sova u_sova (
          .clk               (clk),
          .rst_n             (rst_n),
          .dp_flush          (dp_flush),
          .discard           (eng_discard[e]),
          .s_start           (eng_start_reg[e]),
          .s_slot            (desc_slot),
          .s_first_step      (desc_first),
          .s_out_start       (desc_start),
          .s_last_step       (desc_last),
          .s_first_window    (desc_first_window),
          .s_last_window     (desc_last_window),
          .s_carried         (desc_carried),
          .s_end_given       (desc_end_given),
          .s_job_first       (desc_job_first),
          .s_bind            (desc_bind),
          .s_cursor_offset   (desc_offset),
          .s_cursor_parity   (desc_parity),
          .s_cursor_sys_count(desc_sys_count),
          .s_cursor_par_count(desc_par_count),
          .s_cursor_run      (desc_run),
          .s_cursor_sys_index(desc_sys_index),
          .s_cursor_position (desc_position),
          .m_busy            (eng_busy[e]),
          .m_done            (eng_done[e]),
          .m_seam_valid      (eng_seam_valid[e]),
          .m_seam_state      (eng_seam_state[4*e+:4]),
          .s_seam_valid      (eng_seam_valid_reg[e]),
          .s_seam_state      (eng_seam_state_reg[e]),
          .s_carry_valid     (eng_carry_valid_reg[e]),
          .s_carry_state     (eng_carry_state_reg[e]),
          .m_end_valid       (eng_end_valid[e]),
          .m_end_state       (eng_end_state[4*e+:4]),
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
