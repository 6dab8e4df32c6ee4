// Write encoder checker
`include "wp_defs.vh"

module wp_wenc_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       s_axis_tvalid,
    input logic       s_axis_tready,
    input logic       s_axis_tlast,
    input logic       discard,
    input logic       dp_flush,
    input logic       alloc,
    input logic       alloc_ok,
    input logic       in_wr_en,
    input logic [5:0] buf_state_reg,
    input logic [`WP_WSEQ_W-1:0] next_seq_reg,
    input logic       enc_start,
    input logic       enc_busy,
    input logic       enc_done,
    input logic       out_start,
    input logic       out_busy,
    input logic [`WP_WSEQ_W-1:0] phy_seq,
    input logic       cur_killed,
    input logic [2:0] intake_state,
    input logic [5:0] intake_ptr,
    input logic [8:0] intake_fill,
    input logic [`WP_NB_W-1:0] intake_block,
    input logic [16:0] intake_left,
    input logic [6:0] intake_stages
);

  localparam logic [2:0] BUF_FILL = 3'd1;
  localparam logic [2:0] BUF_ENC = 3'd3;
  localparam logic [2:0] BUF_OUT = 3'd5;

  wire [2:0] state0 = buf_state_reg[2:0];
  wire [2:0] state1 = buf_state_reg[5:3];

  // No transfer during reset
  a_tready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  // A sector starts only in a free buffer
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> alloc_ok);

  // Each stage holds at most one buffer
  a_one_fill :
  assert property (@(posedge clk) disable iff (!rst_n) !(state0 == BUF_FILL && state1 == BUF_FILL));

  a_one_enc :
  assert property (@(posedge clk) disable iff (!rst_n) !(state0 == BUF_ENC && state1 == BUF_ENC));

  a_one_out :
  assert property (@(posedge clk) disable iff (!rst_n) !(state0 == BUF_OUT && state1 == BUF_OUT));

  // Intake writes only into the buffer being filled
  a_fill_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_wr_en |-> state0 == BUF_FILL || state1 == BUF_FILL);

  // Stages start only when idle
  a_enc_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) enc_start |-> !enc_busy);

  a_out_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) out_start |-> !out_busy);

  // A new sector owns a filling buffer from the next cycle
  a_alloc_fill :
  assert property (@(posedge clk) disable iff (!rst_n || dp_flush)
      alloc |=> state0 == BUF_FILL || state1 == BUF_FILL);

  // Sectors in flight never exceed what the sequence numbers can tell apart
  wire [`WP_WSEQ_W-1:0] phy_lag = next_seq_reg - phy_seq;

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) phy_lag <= `WP_WSEQ_W'(`WP_WSEQS - 2));

  // Packet framing seen at the port
  wire  beat = s_axis_tvalid && s_axis_tready;
  logic packet_open;

  always_ff @(posedge clk) begin
    if (!rst_n) packet_open <= 1'b0;
    else if (beat) packet_open <= !s_axis_tlast;
  end

  // A sector starts exactly on the first beat after TLAST or reset
  a_start_on_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> beat && !packet_open);

  a_boundary_starts :
  assert property (@(posedge clk) disable iff (!rst_n) beat && !packet_open |-> alloc);

  // An open packet is either filling its buffer or being discarded
  a_open_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_open && !discard |-> state0 == BUF_FILL || state1 == BUF_FILL);

  a_discard_open :
  assert property (@(posedge clk) disable iff (!rst_n) discard |-> packet_open);

  // Discard runs up to and including the next TLAST
  a_discard_to_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard && !(beat && s_axis_tlast) |=> discard);

  a_flush_discards :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_flush && packet_open && !(beat && s_axis_tlast) |=> discard);

  // Intake: a sector starts from bit zero of an empty pipeline
  localparam logic [2:0] INTAKE_IDLE = 3'd0;
  localparam logic [2:0] INTAKE_FLUSH = 3'd3;

  wire intake_abort = intake_state != INTAKE_IDLE && (dp_flush || cur_killed);

  a_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> intake_ptr == 0 && intake_fill == 0 && intake_stages == 0);

  a_start_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |=> intake_ptr == 0 && intake_fill == 0 && intake_block == 0);

  a_abort_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_abort |=> intake_state == INTAKE_IDLE && intake_ptr == 0 && intake_fill == 0 &&
      intake_block == 0 && intake_left == 0 && intake_stages == 0);

  // At most three beats remain when the intake enters its flush state, 16
  // groups at the slowest BC_M, so 32 cycles leave room for the pipeline
  localparam int FLUSH_MAX = 32;
  int flush_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || intake_state != INTAKE_FLUSH) flush_cycles <= 0;
    else flush_cycles <= flush_cycles + 1;
  end

  a_flush_progress :
  assert property (@(posedge clk) disable iff (!rst_n) flush_cycles < FLUSH_MAX);

  wire unused_chk = enc_done;

endmodule

bind wp_wenc wp_wenc_chk u_wp_wenc_chk (
    .*,
    .intake_state (u_intake.state_reg),
    .intake_ptr   (u_intake.ptr_reg),
    .intake_fill  (u_intake.fill_reg),
    .intake_block (u_intake.block_reg),
    .intake_left  (u_intake.left_reg),
    .intake_stages({
      u_intake.raw_valid_reg,
      u_intake.cur_valid_reg,
      u_intake.next_valid_reg,
      u_intake.group_valid_reg,
      u_intake.lookup_valid_reg,
      u_intake.cw_valid_reg,
      u_intake.beat_valid_reg
    })
);
