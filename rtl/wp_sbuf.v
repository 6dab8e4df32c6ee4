// Sector buffer
`include "wp_defs.vh"

module wp_sbuf (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  dp_flush,
    input  wire                                  fe_beat_valid,
    input  wire [                `WP_BEAT_W-1:0] fe_beat_data,
    input  wire [                 `WP_LANES-1:0] fe_beat_erase,
    input  wire [            `WP_BEAT_IDX_W-1:0] fe_beat_index,
    input  wire                                  fe_beat_last,
    input  wire                                  fe_wr_en,
    input  wire [                `WP_SLOT_W-1:0] fe_wr_slot,
    input  wire [               `WP_ENGINES-1:0] drd_valid,
    output wire [               `WP_ENGINES-1:0] drd_ready,
    input  wire [    `WP_ENGINES*`WP_SLOT_W-1:0] drd_slot,
    input  wire [`WP_ENGINES*`WP_WORD_IDX_W-1:0] drd_word,
    output wire [               `WP_ENGINES-1:0] drd_rsp_valid,
    output wire [   `WP_ENGINES*`WP_DWORD_W-1:0] drd_rsp_data,
    input  wire [               `WP_ENGINES-1:0] dwr_valid,
    output wire [               `WP_ENGINES-1:0] dwr_ready,
    input  wire [    `WP_ENGINES*`WP_SLOT_W-1:0] dwr_slot,
    input  wire [`WP_ENGINES*`WP_WORD_IDX_W-1:0] dwr_word,
    input  wire [   `WP_ENGINES*`WP_LWORD_W-1:0] dwr_data,
    input  wire                                  dld_valid,
    output wire                                  dld_ready,
    input  wire [                `WP_SLOT_W-1:0] dld_slot,
    input  wire [                 `WP_BLK_W-1:0] dld_block,
    output wire                                  dld_rsp_valid,
    output wire [             `WP_BLK_LLR_W-1:0] dld_rsp_data,
    input  wire                                  dext_valid,
    output wire                                  dext_ready,
    input  wire [                `WP_SLOT_W-1:0] dext_slot,
    input  wire [                 `WP_BLK_W-1:0] dext_block,
    input  wire [             `WP_BLK_LLR_W-1:0] dext_data,
    input  wire                                  ddec_valid,
    output wire                                  ddec_ready,
    input  wire [               `WP_STORE_W-1:0] ddec_store,
    input  wire [                 `WP_BLK_W-1:0] ddec_block,
    input  wire [                     `WP_Z-1:0] ddec_data,
    input  wire                                  rrd_valid,
    output wire                                  rrd_ready,
    input  wire [               `WP_STORE_W-1:0] rrd_store,
    input  wire [            `WP_REL_ADDR_W-1:0] rrd_addr,
    output wire                                  rrd_rsp_valid,
    output wire [                          63:0] rrd_rsp_data
);


  localparam integer NE = `WP_ENGINES;
  localparam integer ENG_W = `WP_ENG_W;
  localparam integer BANKS = 16;
  localparam integer BANK_W = 4;
  localparam integer ROW_W = `WP_WORD_IDX_W - BANK_W;
  localparam integer SLOT_ADDR_W = ROW_W + `WP_SLOT_W;
  localparam integer SLOT_ROWS = 72;
  localparam integer SLOT_DEPTH = SLOT_ROWS * `WP_SLOTS;
  localparam integer BLOCK_WORDS = 12;
  localparam [BANK_W-1:0] BLOCK_LAST = 4'd11;
  localparam integer BASE_W = `WP_WORD_IDX_W;
  localparam integer DBANKS = 8;
  localparam integer DBANK_W = 3;
  localparam integer DROW_W = `WP_REL_ADDR_W - DBANK_W;
  localparam integer DEC_ADDR_W = DROW_W + `WP_STORE_W;
  localparam integer DEC_DEPTH = SLOT_ROWS * (1 << `WP_STORE_W);
  localparam integer DEC_W = 64;
  localparam [2:0] BLOCK_DLAST = 3'd5;
  localparam integer SW = `WP_SWORD_W;
  localparam integer LW = `WP_LWORD_W;
  localparam integer LANE_BITS = `WP_LANES * (`WP_SMP_W + 1);

  genvar g;
  integer                      e;
  integer                      j;
  integer                      k;

  // Front-end gather
  reg [       SW-1:0] gather_reg;
  reg [LANE_BITS-1:0] fe_beat_packed;
  wire                fe_beat_take;

  assign fe_beat_take = fe_beat_valid && fe_wr_en;

  always @(*) begin
    for (k = 0; k < `WP_LANES; k = k + 1) begin
      fe_beat_packed[k*(`WP_SMP_W+1)+:`WP_SMP_W+1] = {
        fe_beat_erase[k], fe_beat_data[k*`WP_SMP_W+:`WP_SMP_W]
      };
    end
  end

  always @(posedge clk) begin
    if (fe_beat_take) begin
      gather_reg[fe_beat_index[2:0]*LANE_BITS+:LANE_BITS] <= fe_beat_packed;
    end
  end

  // Write a word in the cycle after its eighth beat
  wire fe_word_next = fe_beat_take && (fe_beat_index[2:0] == 3'd7 || fe_beat_last);
  wire [BANK_W-1:0] fe_bank_next = fe_beat_index[3+:BANK_W];
  wire [SLOT_ADDR_W-1:0] fe_addr_next = {fe_beat_index[`WP_BEAT_IDX_W-1:3+BANK_W], fe_wr_slot};

  // Scale a block number to its first word
  wire [BASE_W-1:0] dld_base = {dld_block, 3'b000} + {1'b0, dld_block, 2'b00};
  wire [BASE_W-1:0] dext_base = {dext_block, 3'b000} + {1'b0, dext_block, 2'b00};

  // Decoder block read stage
  reg                     dld_stage_valid_reg;
  reg [              1:0] dld_stage_turn_reg;
  reg                     dld_read_valid_reg;
  reg [              1:0] dld_read_turn_reg;
  reg                     dld_rsp_valid_reg;
  reg [`WP_BLK_LLR_W-1:0] dld_rsp_data_reg;

  assign dld_ready = 1'b1;

  // Drop the loads taken in the flush cycle and the two before it, because the decoder has
  // already left that decode. Their banks are still read.
  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      dld_stage_valid_reg <= 1'b0;
      dld_read_valid_reg  <= 1'b0;
      dld_rsp_valid_reg   <= 1'b0;
    end else begin
      dld_stage_valid_reg <= dld_valid;
      dld_read_valid_reg  <= dld_stage_valid_reg;
      dld_rsp_valid_reg   <= dld_read_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (dld_valid) begin
      dld_stage_turn_reg <= dld_base[3:2];
    end
    if (dld_stage_valid_reg) begin
      dld_read_turn_reg <= dld_stage_turn_reg;
    end
  end

  // Decoder block write stage
  reg [       BANK_W-1:0] dext_stage_first_reg;
  reg [`WP_BLK_LLR_W-1:0] dext_stage_data_reg;

  assign dext_ready = 1'b1;

  always @(posedge clk) begin
    if (dext_valid) begin
      dext_stage_first_reg <= dext_base[BANK_W-1:0];
      dext_stage_data_reg  <= dext_data;
    end
  end

  // Map a block onto the banks it covers
  function automatic block_bank_used;
    input [BANK_W-1:0] bank;
    input [BANK_W-1:0] first;
    reg [BANK_W-1:0] lane;
    begin
      lane            = bank - first;
      block_bank_used = lane <= BLOCK_LAST;
    end
  endfunction

  function automatic [SLOT_ADDR_W-1:0] block_bank_addr;
    input [BANK_W-1:0] bank;
    input [BASE_W-1:0] base;
    input [`WP_SLOT_W-1:0] slot;
    reg [ROW_W-1:0] row;
    begin
      row             = base[BASE_W-1:BANK_W] + {{(ROW_W - 1) {1'b0}}, bank < base[BANK_W-1:0]};
      block_bank_addr = {row, slot};
    end
  endfunction

  // Claim the banks of next cycle's front-end and decoder accesses
  reg [BANKS-1:0] fe_bank_next_used;
  reg [BANKS-1:0] dld_bank_next_used;
  reg [BANKS-1:0] dext_bank_next_used;

  always @(*) begin
    for (j = 0; j < BANKS; j = j + 1) begin
      fe_bank_next_used[j] = fe_word_next && fe_bank_next == j[BANK_W-1:0];
      dld_bank_next_used[j] = dld_valid && block_bank_used(j[BANK_W-1:0], dld_base[BANK_W-1:0]);
      dext_bank_next_used[j] = dext_valid &&
          block_bank_used(j[BANK_W-1:0], dext_base[BANK_W-1:0]);
    end
  end

  // Engine read requests
  reg  [            NE-1:0] rd_req_valid_reg;
  reg  [     NE*BANK_W-1:0] rd_req_bank_reg;
  reg  [NE*SLOT_ADDR_W-1:0] rd_req_addr_reg;
  wire [            NE-1:0] rd_grant;
  wire [         BANKS-1:0] rd_bank_go;
  wire [   BANKS*ENG_W-1:0] rd_bank_sel;
  wire [         BANKS-1:0] rd_bank_taken;

  // Take the ready from flops, so a request waits one cycle in its buffer before it is granted
  assign drd_ready = ~rd_req_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_valid_reg <= {NE{1'b0}};
    end else begin
      rd_req_valid_reg <= (rd_req_valid_reg & ~rd_grant) | (drd_valid & drd_ready);
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < NE; e = e + 1) begin
      if (drd_valid[e] && drd_ready[e]) begin
        rd_req_bank_reg[e*BANK_W+:BANK_W] <= drd_word[e*`WP_WORD_IDX_W+:BANK_W];
        rd_req_addr_reg[e*SLOT_ADDR_W+:SLOT_ADDR_W] <= {
          drd_word[e*`WP_WORD_IDX_W+BANK_W+:ROW_W], drd_slot[e*`WP_SLOT_W+:`WP_SLOT_W]
        };
      end
    end
  end

  // Reads wait for the front end and the decoder
  assign rd_bank_taken = fe_bank_next_used | dext_bank_next_used;

  wp_sbuf_arb #(
      .REQ_W (ENG_W),
      .BANKS (BANKS),
      .BANK_W(BANK_W)
  ) u_rd_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (rd_req_valid_reg),
      .req_bank  (rd_req_bank_reg),
      .bank_taken(rd_bank_taken),
      .grant     (rd_grant),
      .bank_go   (rd_bank_go),
      .bank_sel  (rd_bank_sel)
  );

  // Engine write requests
  reg  [            NE-1:0] wr_req_valid_reg;
  reg  [     NE*BANK_W-1:0] wr_req_bank_reg;
  reg  [NE*SLOT_ADDR_W-1:0] wr_req_addr_reg;
  reg  [         NE*LW-1:0] wr_req_data_reg;
  wire [            NE-1:0] wr_grant;
  wire [         BANKS-1:0] wr_bank_go;
  wire [   BANKS*ENG_W-1:0] wr_bank_sel;

  assign dwr_ready = ~wr_req_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_valid_reg <= {NE{1'b0}};
    end else begin
      wr_req_valid_reg <= (wr_req_valid_reg & ~wr_grant) | (dwr_valid & dwr_ready);
    end
  end

  // A granted word stays in its buffer through the write cycle, because a new request is taken
  // only at the end of that cycle
  always @(posedge clk) begin
    for (e = 0; e < NE; e = e + 1) begin
      if (dwr_valid[e] && dwr_ready[e]) begin
        wr_req_bank_reg[e*BANK_W+:BANK_W] <= dwr_word[e*`WP_WORD_IDX_W+:BANK_W];
        wr_req_addr_reg[e*SLOT_ADDR_W+:SLOT_ADDR_W] <= {
          dwr_word[e*`WP_WORD_IDX_W+BANK_W+:ROW_W], dwr_slot[e*`WP_SLOT_W+:`WP_SLOT_W]
        };
        wr_req_data_reg[e*LW+:LW] <= dwr_data[e*LW+:LW];
      end
    end
  end

  wp_sbuf_arb #(
      .REQ_W (ENG_W),
      .BANKS (BANKS),
      .BANK_W(BANK_W)
  ) u_wr_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (wr_req_valid_reg),
      .req_bank  (wr_req_bank_reg),
      .bank_taken(dld_bank_next_used),
      .grant     (wr_grant),
      .bank_go   (wr_bank_go),
      .bank_sel  (wr_bank_sel)
  );

  // Slot store banks
  reg  [         BANKS-1:0] sample_en_reg;
  reg  [         BANKS-1:0] sample_we_reg;
  reg  [         BANKS-1:0] ext_en_reg;
  reg  [         BANKS-1:0] ext_we_reg;
  reg  [         BANKS-1:0] det_en_reg;
  reg  [         BANKS-1:0] det_we_reg;
  reg  [   BANKS*ENG_W-1:0] det_sel_reg;
  wire [      BANKS*SW-1:0] sample_rdata;
  wire [      BANKS*LW-1:0] det_rdata;
  wire [      BANKS*LW-1:0] ext_rdata;

  // Register each bank's macro controls, with the enables reset
  always @(posedge clk) begin
    if (!rst_n) begin
      sample_en_reg <= {BANKS{1'b0}};
      ext_en_reg    <= {BANKS{1'b0}};
      det_en_reg    <= {BANKS{1'b0}};
    end else begin
      sample_en_reg <= fe_bank_next_used | rd_bank_go;
      ext_en_reg    <= dext_bank_next_used | rd_bank_go;
      det_en_reg    <= dld_bank_next_used | wr_bank_go;
    end
  end

  always @(posedge clk) begin
    sample_we_reg <= fe_bank_next_used;
    ext_we_reg    <= dext_bank_next_used;
    det_we_reg    <= ~dld_bank_next_used;
    det_sel_reg   <= wr_bank_sel;
  end

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      wire [ENG_W-1:0] rd_sel = rd_bank_sel[g*ENG_W+:ENG_W];
      wire [ENG_W-1:0] wr_sel = wr_bank_sel[g*ENG_W+:ENG_W];
      wire [SLOT_ADDR_W-1:0] rd_addr = rd_req_addr_reg[rd_sel*SLOT_ADDR_W+:SLOT_ADDR_W];
      wire [SLOT_ADDR_W-1:0] wr_addr = wr_req_addr_reg[wr_sel*SLOT_ADDR_W+:SLOT_ADDR_W];
      wire [SLOT_ADDR_W-1:0] dld_addr = block_bank_addr(g, dld_base, dld_slot);
      wire [SLOT_ADDR_W-1:0] dext_addr = block_bank_addr(g, dext_base, dext_slot);
      wire [BANK_W-1:0] dext_lane = g[BANK_W-1:0] - dext_stage_first_reg;
      wire [LW-1:0] dext_word = dext_stage_data_reg[dext_lane*LW+:LW];
      wire [ENG_W-1:0] det_sel = det_sel_reg[g*ENG_W+:ENG_W];
      reg [SLOT_ADDR_W-1:0] sample_addr_reg;
      reg [SLOT_ADDR_W-1:0] ext_addr_reg;
      reg [SLOT_ADDR_W-1:0] det_addr_reg;

      // Give each macro group its own address copy to keep the pin fanout low
      always @(posedge clk) begin
        sample_addr_reg <= fe_bank_next_used[g] ? fe_addr_next : rd_addr;
        ext_addr_reg    <= dext_bank_next_used[g] ? dext_addr : rd_addr;
        det_addr_reg    <= dld_bank_next_used[g] ? dld_addr : wr_addr;
      end

      // Samples
      wp_ram_sp #(
          .DEPTH(SLOT_DEPTH),
          .WIDTH(SW)
      ) u_sample (
          .clk  (clk),
          .en   (sample_en_reg[g]),
          .we   (sample_we_reg[g]),
          .addr (sample_addr_reg),
          .wdata(gather_reg),
          .rdata(sample_rdata[g*SW+:SW])
      );

      // Detector output LLRs
      wp_ram_sp #(
          .DEPTH(SLOT_DEPTH),
          .WIDTH(LW)
      ) u_det_llr (
          .clk  (clk),
          .en   (det_en_reg[g]),
          .we   (det_we_reg[g]),
          .addr (det_addr_reg),
          .wdata(wr_req_data_reg[det_sel*LW+:LW]),
          .rdata(det_rdata[g*LW+:LW])
      );

      // Extrinsic LLRs
      wp_ram_sp #(
          .DEPTH(SLOT_DEPTH),
          .WIDTH(LW)
      ) u_ext_llr (
          .clk  (clk),
          .en   (ext_en_reg[g]),
          .we   (ext_we_reg[g]),
          .addr (ext_addr_reg),
          .wdata(dext_word),
          .rdata(ext_rdata[g*LW+:LW])
      );
    end
  endgenerate

  // Engine read responses
  reg [            NE-1:0] rd_access_reg;
  reg [     NE*BANK_W-1:0] rd_access_bank_reg;
  reg [            NE-1:0] rd_pipe_valid_reg;
  reg [     NE*BANK_W-1:0] rd_pipe_bank_reg;
  reg [            NE-1:0] rd_rsp_valid_reg;
  reg [NE*`WP_DWORD_W-1:0] rd_rsp_data_reg;
  reg [NE*`WP_DWORD_W-1:0] rd_rsp_data_next;
  reg [        BANK_W-1:0] rd_bank;

  // Pick each engine's bank from the RAM outputs
  always @(*) begin
    for (e = 0; e < NE; e = e + 1) begin
      rd_bank = rd_pipe_bank_reg[e*BANK_W+:BANK_W];
      rd_rsp_data_next[e*`WP_DWORD_W+:`WP_DWORD_W] = {
        ext_rdata[rd_bank*LW+:LW], sample_rdata[rd_bank*SW+:SW]
      };
    end
  end

  // Answer engine reads after a flush as well, because each engine counts its reads in flight
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_access_reg     <= {NE{1'b0}};
      rd_pipe_valid_reg <= {NE{1'b0}};
      rd_rsp_valid_reg  <= {NE{1'b0}};
    end else begin
      rd_access_reg     <= rd_grant;
      rd_pipe_valid_reg <= rd_access_reg;
      rd_rsp_valid_reg  <= rd_pipe_valid_reg;
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < NE; e = e + 1) begin
      if (rd_grant[e]) begin
        rd_access_bank_reg[e*BANK_W+:BANK_W] <= rd_req_bank_reg[e*BANK_W+:BANK_W];
      end
      if (rd_access_reg[e]) begin
        rd_pipe_bank_reg[e*BANK_W+:BANK_W] <= rd_access_bank_reg[e*BANK_W+:BANK_W];
      end
      if (rd_pipe_valid_reg[e]) begin
        rd_rsp_data_reg[e*`WP_DWORD_W+:`WP_DWORD_W] <= rd_rsp_data_next[e*`WP_DWORD_W+:`WP_DWORD_W];
      end
    end
  end

  assign drd_rsp_valid = rd_rsp_valid_reg;
  assign drd_rsp_data  = rd_rsp_data_reg;

  // Rotate the block back into lane order
  reg [`WP_BLK_LLR_W-1:0] dld_rsp_data_next;
  reg [       BANK_W-1:0] dld_bank;

  always @(*) begin
    for (k = 0; k < BLOCK_WORDS; k = k + 1) begin
      dld_bank = k[BANK_W-1:0] + {dld_read_turn_reg, 2'b00};
      dld_rsp_data_next[k*LW+:LW] = det_rdata[dld_bank*LW+:LW];
    end
  end

  always @(posedge clk) begin
    if (dld_read_valid_reg) begin
      dld_rsp_data_reg <= dld_rsp_data_next;
    end
  end

  assign dld_rsp_valid = dld_rsp_valid_reg;
  assign dld_rsp_data  = dld_rsp_data_reg;

  // Decision write stage
  reg                      ddec_stage_valid_reg;
  reg [   `WP_STORE_W-1:0] ddec_stage_store_reg;
  reg [`WP_REL_ADDR_W-1:0] ddec_stage_base_reg;
  reg [         `WP_Z-1:0] ddec_stage_data_reg;
  reg [        DBANKS-1:0] ddec_bank_used;

  assign ddec_ready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      ddec_stage_valid_reg <= 1'b0;
    end else begin
      ddec_stage_valid_reg <= ddec_valid;
    end
  end

  always @(posedge clk) begin
    if (ddec_valid) begin
      ddec_stage_store_reg <= ddec_store;
      ddec_stage_base_reg  <= {ddec_block, 2'b00} + {1'b0, ddec_block, 1'b0};
      ddec_stage_data_reg  <= ddec_data;
    end
  end

  // Map a decision block onto the banks it covers
  function automatic dblock_bank_used;
    input [DBANK_W-1:0] bank;
    input [DBANK_W-1:0] first;
    reg [DBANK_W-1:0] lane;
    begin
      lane             = bank - first;
      dblock_bank_used = lane <= BLOCK_DLAST;
    end
  endfunction

  function automatic [DEC_ADDR_W-1:0] dblock_bank_addr;
    input [DBANK_W-1:0] bank;
    input [`WP_REL_ADDR_W-1:0] base;
    input [`WP_STORE_W-1:0] store;
    reg [DROW_W-1:0] row;
    begin
      row = base[`WP_REL_ADDR_W-1:DBANK_W] + {{(DROW_W - 1) {1'b0}}, bank < base[DBANK_W-1:0]};
      dblock_bank_addr = {row, store};
    end
  endfunction

  always @(*) begin
    for (j = 0; j < DBANKS; j = j + 1) begin
      ddec_bank_used[j] = ddec_stage_valid_reg &&
          dblock_bank_used(j[DBANK_W-1:0], ddec_stage_base_reg[DBANK_W-1:0]);
    end
  end

  // Release read requests
  reg                   rrd_req_valid_reg;
  reg  [   DBANK_W-1:0] rrd_req_bank_reg;
  reg  [DEC_ADDR_W-1:0] rrd_req_addr_reg;
  wire                  rrd_go;
  reg                   rrd_pipe_valid_reg;
  reg  [   DBANK_W-1:0] rrd_pipe_bank_reg;
  reg                   rrd_rsp_valid_reg;
  reg  [     DEC_W-1:0] rrd_rsp_data_reg;

  assign rrd_go    = rrd_req_valid_reg && !ddec_bank_used[rrd_req_bank_reg];
  assign rrd_ready = !rrd_req_valid_reg || rrd_go;

  // Answer release reads after a flush as well, because a flushed packet is still read to its end
  always @(posedge clk) begin
    if (!rst_n) begin
      rrd_req_valid_reg  <= 1'b0;
      rrd_pipe_valid_reg <= 1'b0;
      rrd_rsp_valid_reg  <= 1'b0;
    end else begin
      rrd_req_valid_reg  <= (rrd_req_valid_reg && !rrd_go) || (rrd_valid && rrd_ready);
      rrd_pipe_valid_reg <= rrd_go;
      rrd_rsp_valid_reg  <= rrd_pipe_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (rrd_valid && rrd_ready) begin
      rrd_req_bank_reg <= rrd_addr[DBANK_W-1:0];
      rrd_req_addr_reg <= {rrd_addr[`WP_REL_ADDR_W-1:DBANK_W], rrd_store};
    end
    if (rrd_go) begin
      rrd_pipe_bank_reg <= rrd_req_bank_reg;
    end
  end

  // Decision store banks
  wire [DBANKS*DEC_W-1:0] dec_rdata;

  generate
    for (g = 0; g < DBANKS; g = g + 1) begin : g_dbank
      wire [DBANK_W-1:0] lane = g[DBANK_W-1:0] - ddec_stage_base_reg[DBANK_W-1:0];
      wire [DEC_ADDR_W-1:0] ddec_addr = dblock_bank_addr(
          g, ddec_stage_base_reg, ddec_stage_store_reg
      );
      wire rrd_here = rrd_go && rrd_req_bank_reg == g;

      wp_ram_sp #(
          .DEPTH(DEC_DEPTH),
          .WIDTH(DEC_W)
      ) u_decision (
          .clk  (clk),
          .en   (ddec_bank_used[g] || rrd_here),
          .we   (ddec_bank_used[g]),
          .addr (ddec_bank_used[g] ? ddec_addr : rrd_req_addr_reg),
          .wdata(ddec_stage_data_reg[lane*DEC_W+:DEC_W]),
          .rdata(dec_rdata[g*DEC_W+:DEC_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rrd_pipe_valid_reg) begin
      rrd_rsp_data_reg <= dec_rdata[rrd_pipe_bank_reg*DEC_W+:DEC_W];
    end
  end

  assign rrd_rsp_valid = rrd_rsp_valid_reg;
  assign rrd_rsp_data  = rrd_rsp_data_reg;

endmodule
