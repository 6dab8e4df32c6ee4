// Release unit
`include "wp_defs.vh"

module wp_release (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      dp_flush,
    input  wire                      tbl_wr_valid,
    input  wire [    `WP_TSEL_W-1:0] tbl_wr_sel,
    input  wire                      tbl_wr_bank,
    input  wire [   `WP_TADDR_W-1:0] tbl_wr_addr,
    input  wire [              31:0] tbl_wr_data,
    input  wire                      tbl_open,
    input  wire [    `WP_TSEL_W-1:0] tbl_open_sel,
    input  wire                      tbl_open_bank,
    output wire                      tbl_dup_err,
    input  wire                      rel_valid,
    output wire                      rel_ready,
    input  wire [   `WP_STORE_W-1:0] rel_store,
    input  wire                      rel_zero,
    input  wire [    `WP_BIND_W-1:0] rel_bind,
    input  wire [   `WP_TUSER_W-1:0] rel_status,
    output wire                      rel_done,
    output wire                      rrd_valid,
    input  wire                      rrd_ready,
    output wire [   `WP_STORE_W-1:0] rrd_store,
    output wire [`WP_REL_ADDR_W-1:0] rrd_addr,
    input  wire                      rrd_rsp_valid,
    input  wire [              63:0] rrd_rsp_data,
    output wire [              63:0] m_axis_tdata,
    output wire                      m_axis_tlast,
    output wire [   `WP_TUSER_W-1:0] m_axis_tuser,
    output wire                      m_axis_tvalid,
    input  wire                      m_axis_tready
);

  localparam integer WORD_W = 64;
  localparam integer WORD_COUNT_W = 11;
  localparam integer DATA_COUNT_W = 16;
  localparam integer BEAT_COUNT_W = 10;
  localparam integer CODED_W = `WP_B_CODED_W;
  localparam integer MN_W = `WP_B_BC_MN_W;

  // Response FIFO and output FIFO depths
  localparam integer RSP_DEPTH = 8;
  localparam integer RSP_PTR_W = 3;
  localparam integer OUT_DEPTH = 8;
  localparam integer OUT_PTR_W = 3;
  localparam integer CREDIT_W = 4;

  // Codeword gearbox
  localparam integer GEAR_W = 2 * WORD_W;
  localparam integer FILL_W = 8;
  localparam integer CW_MAX = `WP_CB_CW_W;
  localparam integer DATA_MAX = `WP_CB_DATA_W;

  // Packer
  localparam integer PACK_W = WORD_W + DATA_MAX;
  localparam integer PACK_FILL_W = 7;

  localparam [1:0] ITEM_ZERO = 2'd0;
  localparam [1:0] ITEM_WORD = 2'd1;
  localparam [1:0] ITEM_CODE = 2'd2;

  localparam [BEAT_COUNT_W-1:0] LAST_BEAT_4K = 511;
  localparam [BEAT_COUNT_W-1:0] LAST_BEAT_512 = 63;
  localparam [FILL_W-1:0] GEAR_APPEND_MAX = 8'd64;
  localparam [PACK_FILL_W-1:0] PACK_BEAT = 7'd64;
  localparam [CREDIT_W-1:0] RSP_CREDITS = 4'd8;
  localparam [CREDIT_W-1:0] OUT_CREDITS = 4'd8;
  localparam [MN_W-1:0] M_MAX = 4'd8;
  localparam [MN_W-1:0] N_MAX = 4'd10;

  // Release jobs use only the format fields of the binding
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`WP_BIND_W-1:0] unused_bind = rel_bind;
  /* verilator lint_on UNUSEDSIGNAL */

  // Job registers
  reg job_active_reg;
  reg job_zero_reg;
  reg job_bc_reg;
  reg [MN_W-1:0] job_m_reg;
  reg [MN_W-1:0] job_n_reg;
  reg job_bank_reg;
  reg job_size4k_reg;
  reg job_scramble_reg;
  reg [CODED_W-1:0] job_coded_reg;
  reg [WORD_COUNT_W-1:0] job_coded_words_reg;
  reg [`WP_NB_W-1:0] job_sys_blocks_reg;
  reg [`WP_MB_W-1:0] job_mb_reg;
  reg [`WP_B_PPER_W-1:0] job_pper_reg;
  reg [`WP_TUSER_W-1:0] job_status_reg;
  reg job_flushed_reg;
  reg job_tail_sent_reg;

  wire accept = rel_valid && rel_ready;

  // Decode the binding of a new job
  wire [`WP_NB_W-1:0] bind_nb = rel_bind[`WP_B_NB_LSB+:`WP_NB_W];
  wire [`WP_MB_W-1:0] bind_mb = rel_bind[`WP_B_MB_LSB+:`WP_MB_W];
  wire [MN_W-1:0] bind_m = rel_bind[`WP_B_BC_M_LSB+:MN_W];
  wire [MN_W-1:0] bind_n = rel_bind[`WP_B_BC_N_LSB+:MN_W];
  wire [CODED_W-1:0] bind_coded = rel_bind[`WP_B_CODED_LSB+:CODED_W];
  // Round CODED up to whole 64-bit words
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CODED_W:0] bind_coded_round = {1'b0, bind_coded} + 17'd63;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`WP_NB_W:0] bind_sys = {1'b0, bind_nb} - {4'd0, bind_mb};
  wire [`WP_B_SCR_SEED_W-1:0] bind_seed = rel_bind[`WP_B_SCR_SEED_LSB+:`WP_B_SCR_SEED_W];

  // Keep out-of-range block-code sizes from stalling the gearbox
  wire [MN_W-1:0] clamp_m = (bind_m == {MN_W{1'b0}}) ? 4'd1 : (bind_m > M_MAX) ? M_MAX : bind_m;
  wire [MN_W-1:0] clamp_n = (bind_n == {MN_W{1'b0}}) ? 4'd1 : (bind_n > N_MAX) ? N_MAX : bind_n;

  // Pipeline progress flags
  wire fetch_done;
  wire gear_done;
  wire out_last_accept;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_active_reg      <= 1'b0;
      job_zero_reg        <= 1'b0;
      job_bc_reg          <= 1'b0;
      job_m_reg           <= 4'd1;
      job_n_reg           <= 4'd1;
      job_bank_reg        <= 1'b0;
      job_size4k_reg      <= 1'b0;
      job_scramble_reg    <= 1'b0;
      job_coded_reg       <= {CODED_W{1'b0}};
      job_coded_words_reg <= {WORD_COUNT_W{1'b0}};
      job_sys_blocks_reg  <= {`WP_NB_W{1'b0}};
      job_mb_reg          <= {`WP_MB_W{1'b0}};
      job_pper_reg        <= {`WP_B_PPER_W{1'b0}};
      job_status_reg      <= {`WP_TUSER_W{1'b0}};
      job_flushed_reg     <= 1'b0;
      job_tail_sent_reg   <= 1'b0;
    end else if (accept) begin
      job_active_reg      <= 1'b1;
      job_zero_reg        <= rel_zero;
      job_bc_reg          <= rel_bind[`WP_B_BC_EN_BIT];
      job_m_reg           <= clamp_m;
      job_n_reg           <= clamp_n;
      job_bank_reg        <= rel_bind[`WP_B_BC_BANK_BIT];
      job_size4k_reg      <= rel_bind[`WP_B_SIZE4K_BIT];
      job_scramble_reg    <= rel_bind[`WP_B_SCR_EN_BIT] && !rel_zero;
      job_coded_reg       <= bind_coded;
      job_coded_words_reg <= bind_coded_round[CODED_W:6];
      job_sys_blocks_reg  <= bind_sys[`WP_NB_W] ? {`WP_NB_W{1'b0}} : bind_sys[`WP_NB_W-1:0];
      job_mb_reg          <= bind_mb;
      job_pper_reg        <= rel_bind[`WP_B_PPER_LSB+:`WP_B_PPER_W];
      job_status_reg      <= rel_status;
      job_flushed_reg     <= dp_flush;
      job_tail_sent_reg   <= 1'b0;
    end else begin
      if (dp_flush && job_active_reg) begin
        job_flushed_reg <= 1'b1;
      end
      if (out_last_accept) begin
        job_tail_sent_reg <= 1'b1;
      end

      // Free the job once its packet is out and its reads are drained
      if (job_active_reg && job_tail_sent_reg && fetch_done && gear_done) begin
        job_active_reg <= 1'b0;
      end
    end
  end

  assign rel_ready = !job_active_reg;

  // Decision-store reads
  reg  [    CREDIT_W-1:0] rsp_credit_reg;
  wire                    fetch_issue;
  wire [WORD_COUNT_W-1:0] fetched_words;

  wp_release_fetch #(
      .WORD_COUNT_W(WORD_COUNT_W)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (accept),
      .start_zero   (rel_zero),
      .store        (rel_store),
      .bypass       (!job_bc_reg),
      .size4k       (job_size4k_reg),
      .coded_words  (job_coded_words_reg),
      .sys_blocks   (job_sys_blocks_reg),
      .parity_blocks(job_mb_reg),
      .parity_period(job_pper_reg),
      .credit_ok    (rsp_credit_reg != {CREDIT_W{1'b0}}),
      .issue        (fetch_issue),
      .issued_words (fetched_words),
      .done         (fetch_done),
      .rrd_valid    (rrd_valid),
      .rrd_ready    (rrd_ready),
      .rrd_store    (rrd_store),
      .rrd_addr     (rrd_addr)
  );

  // Response FIFO
  reg  [   WORD_W-1:0] rsp_mem        [0:RSP_DEPTH-1];
  reg  [RSP_PTR_W-1:0] rsp_wr_ptr_reg;
  reg  [RSP_PTR_W-1:0] rsp_rd_ptr_reg;
  reg  [ CREDIT_W-1:0] rsp_count_reg;
  wire                 rsp_pop;

  always @(posedge clk) begin
    if (rrd_rsp_valid) begin
      rsp_mem[rsp_wr_ptr_reg] <= rrd_rsp_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_wr_ptr_reg <= {RSP_PTR_W{1'b0}};
      rsp_rd_ptr_reg <= {RSP_PTR_W{1'b0}};
      rsp_count_reg  <= {CREDIT_W{1'b0}};
      rsp_credit_reg <= RSP_CREDITS;
    end else begin
      if (rrd_rsp_valid) begin
        rsp_wr_ptr_reg <= rsp_wr_ptr_reg + 1'b1;
      end
      if (rsp_pop) begin
        rsp_rd_ptr_reg <= rsp_rd_ptr_reg + 1'b1;
      end
      rsp_count_reg  <= rsp_count_reg + {{(CREDIT_W - 1) {1'b0}}, rrd_rsp_valid} -
          {{(CREDIT_W - 1) {1'b0}}, rsp_pop};
      rsp_credit_reg <= rsp_credit_reg + {{(CREDIT_W - 1) {1'b0}}, rsp_pop} -
          {{(CREDIT_W - 1) {1'b0}}, fetch_issue};
    end
  end

  // Issue stage state
  reg [CREDIT_W-1:0] out_credit_reg;
  reg [WORD_COUNT_W-1:0] gear_words_reg;
  reg [DATA_COUNT_W-1:0] gear_data_reg;
  reg [BEAT_COUNT_W-1:0] gear_beats_reg;
  reg [GEAR_W-1:0] gear_buf_reg;
  reg [FILL_W-1:0] gear_fill_reg;
  reg gear_issued_reg;

  // Words of this job that are still to come
  wire real_pending = gear_words_reg != fetched_words;
  wire word_real = real_pending && rsp_count_reg != {CREDIT_W{1'b0}};
  wire word_zero = fetch_done && !real_pending;
  wire word_ready = word_real || word_zero;

  // Clear the bits of the last word beyond CODED
  wire partial_word = gear_words_reg == {1'b0, job_coded_reg[CODED_W-1:6]} &&
      job_coded_reg[5:0] != 6'd0;
  wire [WORD_W-1:0] word_mask = partial_word ? low_mask(job_coded_reg[5:0]) : {WORD_W{1'b1}};
  wire [WORD_W-1:0] word_data = word_real ? (rsp_mem[rsp_rd_ptr_reg] & word_mask) : {WORD_W{1'b0}};

  wire gear_active = job_active_reg && !gear_issued_reg;
  wire out_room = out_credit_reg != {CREDIT_W{1'b0}};
  wire [BEAT_COUNT_W-1:0] last_beat = job_size4k_reg ? LAST_BEAT_4K : LAST_BEAT_512;

  // Extract one codeword, first media bit as its MSB
  wire [FILL_W-1:0] n_wide = {{(FILL_W - MN_W) {1'b0}}, job_n_reg};
  wire code_ready = gear_fill_reg >= n_wide;
  wire [CW_MAX-1:0] codeword = reverse_code(gear_buf_reg[CW_MAX-1:0]) >> (N_MAX - job_n_reg);

  // Count the user bits a codeword adds
  wire [DATA_COUNT_W-1:0] data_next = gear_data_reg + {{(DATA_COUNT_W - MN_W) {1'b0}}, job_m_reg};
  wire data_full = job_size4k_reg ? data_next[15] : (data_next[15:12] != 4'd0);

  // Gearbox shift and refill
  wire extract = job_bc_reg && gear_active && out_room && code_ready;
  wire [FILL_W-1:0] fill_after = gear_fill_reg - (extract ? n_wide : {FILL_W{1'b0}});
  wire [GEAR_W-1:0] gear_shifted = extract ? (gear_buf_reg >> job_n_reg) : gear_buf_reg;
  wire [GEAR_W-1:0] gear_incoming = {{WORD_W{1'b0}}, word_data} << fill_after;

  // Issue decision per job kind
  reg issue;
  reg issue_last;
  reg [1:0] issue_kind;
  reg [WORD_W-1:0] issue_data;
  reg append;

  always @(*) begin
    issue      = 1'b0;
    issue_last = 1'b0;
    issue_kind = ITEM_ZERO;
    issue_data = {WORD_W{1'b0}};
    append     = 1'b0;
    if (job_zero_reg) begin
      issue      = gear_active && out_room;
      issue_last = gear_beats_reg == last_beat;
    end else if (!job_bc_reg) begin
      issue      = gear_active && out_room && word_ready;
      issue_last = gear_beats_reg == last_beat;
      issue_kind = ITEM_WORD;
      issue_data = word_data;
      append     = issue;
    end else begin
      issue      = extract;
      issue_last = data_full;
      issue_kind = ITEM_CODE;
      issue_data = {{(WORD_W - CW_MAX) {1'b0}}, codeword};
      append     = gear_active && word_ready && fill_after <= GEAR_APPEND_MAX;
    end
  end


  // Drop unused words of a finished job
  wire drain = job_active_reg && gear_issued_reg && word_real;
  assign rsp_pop   = (append && word_real) || drain;
  assign gear_done = gear_issued_reg && fetch_done && !real_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      gear_words_reg  <= {WORD_COUNT_W{1'b0}};
      gear_data_reg   <= {DATA_COUNT_W{1'b0}};
      gear_beats_reg  <= {BEAT_COUNT_W{1'b0}};
      gear_buf_reg    <= {GEAR_W{1'b0}};
      gear_fill_reg   <= {FILL_W{1'b0}};
      gear_issued_reg <= 1'b1;
    end else if (accept) begin
      gear_words_reg  <= {WORD_COUNT_W{1'b0}};
      gear_data_reg   <= {DATA_COUNT_W{1'b0}};
      gear_beats_reg  <= {BEAT_COUNT_W{1'b0}};
      gear_buf_reg    <= {GEAR_W{1'b0}};
      gear_fill_reg   <= {FILL_W{1'b0}};
      gear_issued_reg <= 1'b0;
    end else begin
      if (rsp_pop) begin
        gear_words_reg <= gear_words_reg + 1'b1;
      end
      if (issue) begin
        gear_beats_reg <= gear_beats_reg + 1'b1;
        gear_data_reg  <= data_next;
        if (issue_last) begin
          gear_issued_reg <= 1'b1;
        end
      end
      if (job_bc_reg && gear_active) begin
        gear_buf_reg  <= append ? (gear_shifted | gear_incoming) : gear_shifted;
        gear_fill_reg <= append ? (fill_after + GEAR_APPEND_MAX) : fill_after;
      end
    end
  end

  // Lookup stage 1: inverse table address
  reg              item1_valid_reg;
  reg [       1:0] item1_kind_reg;
  reg [WORD_W-1:0] item1_data_reg;
  reg              item1_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      item1_valid_reg <= 1'b0;
      item1_kind_reg  <= ITEM_ZERO;
      item1_data_reg  <= {WORD_W{1'b0}};
      item1_last_reg  <= 1'b0;
    end else begin
      item1_valid_reg <= issue;
      if (issue) begin
        item1_kind_reg <= issue_kind;
        item1_data_reg <= issue_data;
        item1_last_reg <= issue_last;
      end
    end
  end

  // Inverse codebook
  wire                item2_flag;
  wire [DATA_MAX-1:0] lookup_data;

  wp_release_inverse u_inverse (
      .clk          (clk),
      .rst_n        (rst_n),
      .tbl_wr_valid (tbl_wr_valid),
      .tbl_wr_sel   (tbl_wr_sel),
      .tbl_wr_bank  (tbl_wr_bank),
      .tbl_wr_addr  (tbl_wr_addr),
      .tbl_wr_data  (tbl_wr_data),
      .tbl_open     (tbl_open),
      .tbl_open_sel (tbl_open_sel),
      .tbl_open_bank(tbl_open_bank),
      .tbl_dup_err  (tbl_dup_err),
      .lookup_ren   (item1_valid_reg && item1_kind_reg == ITEM_CODE),
      .lookup_take  (item1_valid_reg),
      .lookup_bank  (job_bank_reg),
      .lookup_code  (item1_data_reg[CW_MAX-1:0]),
      .lookup_flag  (item2_flag),
      .lookup_data  (lookup_data)
  );

  // Lookup stage 2: inverse table data
  reg              item2_valid_reg;
  reg [       1:0] item2_kind_reg;
  reg [WORD_W-1:0] item2_data_reg;
  reg              item2_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      item2_valid_reg <= 1'b0;
      item2_kind_reg  <= ITEM_ZERO;
      item2_data_reg  <= {WORD_W{1'b0}};
      item2_last_reg  <= 1'b0;
    end else begin
      item2_valid_reg <= item1_valid_reg;
      if (item1_valid_reg) begin
        item2_kind_reg <= item1_kind_reg;
        item2_data_reg <= item1_data_reg;
        item2_last_reg <= item1_last_reg;
      end
    end
  end

  // Pack user bits, first bit of a word at its MSB
  reg [PACK_W-1:0] pack_acc_reg;
  reg [PACK_FILL_W-1:0] pack_fill_reg;
  reg pack_invalid_reg;

  wire item2_code = item2_valid_reg && item2_kind_reg == ITEM_CODE;
  wire [DATA_MAX-1:0] user_bits = item2_flag ? lookup_data : {DATA_MAX{1'b0}};
  wire [DATA_MAX-1:0] user_stream = reverse_data(user_bits) >> (M_MAX - job_m_reg);
  wire [PACK_W-1:0] pack_merged = pack_acc_reg | ({{WORD_W{1'b0}}, user_stream} << pack_fill_reg);
  wire [PACK_FILL_W-1:0] pack_fill_next = pack_fill_reg + {{(PACK_FILL_W - MN_W) {1'b0}}, job_m_reg};
  wire pack_emit = pack_fill_next >= PACK_BEAT || item2_last_reg;
  wire pack_invalid_next = pack_invalid_reg || !item2_flag;

  // Beat stage
  reg beat_valid_reg;
  reg [WORD_W-1:0] beat_data_reg;
  reg beat_last_reg;
  reg beat_invalid_reg;
  wire code_no_beat = item2_code && !pack_emit;

  always @(posedge clk) begin
    if (!rst_n) begin
      pack_acc_reg     <= {PACK_W{1'b0}};
      pack_fill_reg    <= {PACK_FILL_W{1'b0}};
      pack_invalid_reg <= 1'b0;
      beat_valid_reg   <= 1'b0;
      beat_data_reg    <= {WORD_W{1'b0}};
      beat_last_reg    <= 1'b0;
      beat_invalid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= item2_valid_reg && !code_no_beat;
      if (item2_code) begin
        pack_invalid_reg <= item2_last_reg ? 1'b0 : pack_invalid_next;
        if (item2_last_reg) begin
          pack_acc_reg  <= {PACK_W{1'b0}};
          pack_fill_reg <= {PACK_FILL_W{1'b0}};
        end else if (pack_emit) begin
          pack_acc_reg  <= pack_merged >> WORD_W;
          pack_fill_reg <= pack_fill_next - PACK_BEAT;
        end else begin
          pack_acc_reg  <= pack_merged;
          pack_fill_reg <= pack_fill_next;
        end
      end
      if (item2_valid_reg) begin
        beat_data_reg    <= item2_code ? pack_merged[WORD_W-1:0] : item2_data_reg;
        beat_last_reg    <= item2_last_reg;
        beat_invalid_reg <= item2_code && pack_invalid_next;
      end
    end
  end

  // Descramble
  reg [`WP_B_SCR_SEED_W-1:0] lfsr_reg;
  wire [`WP_B_SCR_SEED_W-1:0] seed_state = (bind_seed == 16'd0) ? 16'hFFFF : bind_seed;
  wire [WORD_W-1:0] scramble_word = scramble_bits(lfsr_reg);
  wire [          WORD_W-1:0] plain_data = beat_data_reg ^
      (job_scramble_reg ? scramble_word : {WORD_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      lfsr_reg <= 16'hFFFF;
    end else if (accept) begin
      lfsr_reg <= seed_state;
    end else if (beat_valid_reg) begin
      lfsr_reg <= scramble_advance(lfsr_reg);
    end
  end

  // Output FIFO
  reg [WORD_W-1:0] out_data_mem[0:OUT_DEPTH-1];
  reg [OUT_DEPTH-1:0] out_last_mem;
  reg [OUT_DEPTH-1:0] out_invalid_mem;
  reg [OUT_PTR_W-1:0] out_wr_ptr_reg;
  reg [OUT_PTR_W-1:0] out_rd_ptr_reg;
  reg [CREDIT_W-1:0] out_count_reg;
  reg tvalid_reg;
  wire out_pop = out_count_reg != {CREDIT_W{1'b0}} && (!tvalid_reg || m_axis_tready);

  always @(posedge clk) begin
    if (beat_valid_reg) begin
      out_data_mem[out_wr_ptr_reg]    <= plain_data;
      out_last_mem[out_wr_ptr_reg]    <= beat_last_reg;
      out_invalid_mem[out_wr_ptr_reg] <= beat_invalid_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_wr_ptr_reg <= {OUT_PTR_W{1'b0}};
      out_rd_ptr_reg <= {OUT_PTR_W{1'b0}};
      out_count_reg  <= {CREDIT_W{1'b0}};
      out_credit_reg <= OUT_CREDITS;
    end else begin
      if (beat_valid_reg) begin
        out_wr_ptr_reg <= out_wr_ptr_reg + 1'b1;
      end
      if (out_pop) begin
        out_rd_ptr_reg <= out_rd_ptr_reg + 1'b1;
      end
      out_count_reg  <= out_count_reg + {{(CREDIT_W - 1) {1'b0}}, beat_valid_reg} -
          {{(CREDIT_W - 1) {1'b0}}, out_pop};
      out_credit_reg <= out_credit_reg + {{(CREDIT_W - 1) {1'b0}}, out_pop} +
          {{(CREDIT_W - 1) {1'b0}}, code_no_beat} - {{(CREDIT_W - 1) {1'b0}}, issue};
    end
  end

  // Output register, zeroed and marked after a flush. The store is still read
  // to the end of the packet, so a flushed packet keeps its timing and length.
  reg [WORD_W-1:0] tdata_reg;
  reg tlast_reg;
  reg [`WP_TUSER_W-1:0] tuser_reg;
  wire flushed = job_flushed_reg || dp_flush;
  wire [    `WP_TUSER_W-1:0] head_status = job_status_reg |
      ({{(`WP_TUSER_W - 1) {1'b0}}, out_invalid_mem[out_rd_ptr_reg]} << `WP_TU_INVALID_BIT);

  always @(posedge clk) begin
    if (!rst_n) begin
      tvalid_reg <= 1'b0;
      tdata_reg  <= {WORD_W{1'b0}};
      tlast_reg  <= 1'b0;
      tuser_reg  <= {`WP_TUSER_W{1'b0}};
    end else if (out_pop) begin
      tvalid_reg <= 1'b1;
      tdata_reg  <= flushed ? {WORD_W{1'b0}} : out_data_mem[out_rd_ptr_reg];
      tlast_reg  <= out_last_mem[out_rd_ptr_reg];
      tuser_reg  <= head_status;
      if (flushed) begin
        tuser_reg[`WP_TU_OUT_LSB+:`WP_OUT_W] <= `WP_OUT_FLUSHED;
      end
    end else if (m_axis_tready) begin
      tvalid_reg <= 1'b0;
    end
  end

  assign out_last_accept = m_axis_tvalid && m_axis_tready && tlast_reg;
  assign rel_done        = out_last_accept;
  // Hold TVALID low from the first cycle of a reset
  assign m_axis_tvalid   = tvalid_reg && rst_n;
  assign m_axis_tdata    = tdata_reg;
  assign m_axis_tlast    = tlast_reg;
  assign m_axis_tuser    = tuser_reg;

  // Mask of the low bits below a count
  function automatic [WORD_W-1:0] low_mask;
    input [5:0] count;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < WORD_W; bit_index = bit_index + 1) begin
        low_mask[bit_index] = bit_index < count;
      end
    end
  endfunction

  // Bit reversal of the codeword window
  function automatic [CW_MAX-1:0] reverse_code;
    input [CW_MAX-1:0] value;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < CW_MAX; bit_index = bit_index + 1) begin
        reverse_code[bit_index] = value[CW_MAX-1-bit_index];
      end
    end
  endfunction

  // Bit reversal of a data word
  function automatic [DATA_MAX-1:0] reverse_data;
    input [DATA_MAX-1:0] value;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < DATA_MAX; bit_index = bit_index + 1) begin
        reverse_data[bit_index] = value[DATA_MAX-1-bit_index];
      end
    end
  endfunction

  // Scrambler bits s_i for 64 shifts, s_0 in bit 0
  function automatic [WORD_W-1:0] scramble_bits;
    input [`WP_B_SCR_SEED_W-1:0] state;
    reg [`WP_B_SCR_SEED_W-1:0] lfsr;
    integer step;
    begin
      lfsr = state;
      for (step = 0; step < WORD_W; step = step + 1) begin
        scramble_bits[step] = lfsr[15];
        lfsr = {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
      end
    end
  endfunction

  // Scrambler state after 64 shifts
  function automatic [`WP_B_SCR_SEED_W-1:0] scramble_advance;
    input [`WP_B_SCR_SEED_W-1:0] state;
    integer step;
    begin
      scramble_advance = state;
      for (step = 0; step < WORD_W; step = step + 1) begin
        scramble_advance = {
          scramble_advance[14:0],
          scramble_advance[15] ^ scramble_advance[13] ^ scramble_advance[12] ^ scramble_advance[10]
        };
      end
    end
  endfunction

endmodule
