// SOVA engine checker
`include "wp_defs.vh"

module wp_sova_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      dp_flush,
    input logic                      s_start,
    input logic [    `WP_SLOT_W-1:0] s_slot,
    input logic [              15:0] s_first_step,
    input logic [              15:0] s_out_start,
    input logic                      s_first_window,
    input logic [               3:0] start_state_reg,
    input logic                      m_rd_valid,
    input logic                      s_rd_ready,
    input logic [`WP_WORD_IDX_W-1:0] m_rd_word,
    input logic                      s_rsp_valid,
    input logic                      m_wr_valid,
    input logic                      s_wr_ready,
    input logic [`WP_WORD_IDX_W-1:0] m_wr_word,
    input logic [   `WP_LWORD_W-1:0] m_wr_data,
    input logic [               1:0] outstanding_reg,
    input logic [               2:0] in_count_reg,
    input logic [               2:0] out_count_reg,
    input logic                      advance,
    input logic                      feed_valid_reg,
    input logic [              31:0] feed_enables,
    input logic                      pm_out_valid,
    input logic                      pm_out_bit,
    input logic [              15:0] out_pos_reg,
    input logic                      m_seam_valid,
    input logic [               3:0] m_seam_state,
    input logic [              15:0] out_from_reg,
    input logic [               6:0] pmem_reg,
    input logic                      m_conflict,
    input logic                      join_taken,
    input logic [               3:0] join_state
);

  localparam int SPAN = 1024;

  import "DPI-C" function void wp_det_path_bit(
    input int slot,
    input int position,
    input int value
  );

  // Record the enables of every fed step and every emitted bit
  logic [31:0] enables_seen[SPAN];
  logic        bit_seen    [SPAN];
  logic [15:0] feed_pos;
  logic        branch_bad;
  logic [ 4:0] branch;
  int          bad_pos;

  always @(posedge clk) begin
    if (s_start) begin
      feed_pos <= s_first_step;
      if (s_first_window) begin
        for (int i = 1; i <= 4; i++) begin
          bit_seen[(SPAN-i)%SPAN] <= start_state_reg[i-1];
        end
      end
    end else if (advance && feed_valid_reg) begin
      enables_seen[feed_pos%SPAN] <= feed_enables;
      feed_pos <= feed_pos + 16'd1;
    end
    if (m_seam_valid) begin
      for (int i = 1; i <= 4; i++) begin
        bit_seen[(int'(out_from_reg)-int'(pmem_reg)-i+SPAN)%SPAN] <= m_seam_state[i-1];
      end
    end
    if (join_taken) begin
      for (int i = 1; i <= 4; i++) begin
        bit_seen[(int'(out_from_reg)-int'(pmem_reg)-i+SPAN)%SPAN] <= join_state[i-1];
      end
    end
    if (advance && pm_out_valid) begin
      bit_seen[out_pos_reg%SPAN] <= pm_out_bit;
    end
  end

  // Hand each output decision to the sector checker of wp_det. The slot and
  // first output bit are taken after the call, so that a window that starts
  // in the cycle of its predecessor's last bit does not take that bit.
  int window_slot;
  int window_out_start;
  always @(posedge clk) begin
    if (rst_n && !dp_flush && advance && pm_out_valid && int'(out_pos_reg) >= window_out_start)
      wp_det_path_bit(window_slot, int'(out_pos_reg), int'(pm_out_bit));
    if (s_start) begin
      window_slot = int'(s_slot);
      window_out_start = int'(s_out_start);
    end
  end

  // Check the branch that ends at each emitted bit
  always_comb begin
    branch = {
      bit_seen[(int'(out_pos_reg)-4+SPAN)%SPAN],
      bit_seen[(int'(out_pos_reg)-3+SPAN)%SPAN],
      bit_seen[(int'(out_pos_reg)-2+SPAN)%SPAN],
      bit_seen[(int'(out_pos_reg)-1+SPAN)%SPAN],
      pm_out_bit
    };
    branch_bad = !enables_seen[out_pos_reg%SPAN][branch];
  end

  // Emitted decisions follow enabled branches only
  property p_branch_allowed;
    @(posedge clk) disable iff (!rst_n || dp_flush) (advance && pm_out_valid) |-> !branch_bad;
  endproperty
  a_branch_allowed :
  assert property (p_branch_allowed)
  else $error("wp_sova: emitted bit %0d takes disabled branch %0d", out_pos_reg, branch);

  // The neighbour's seam state is always reachable
  property p_no_conflict;
    @(posedge clk) disable iff (!rst_n) !m_conflict;
  endproperty
  a_no_conflict :
  assert property (p_no_conflict)
  else $error("wp_sova: seam state of the next window was not valid");

  // Read requests hold until accepted
  property p_read_stable;
    @(posedge clk) disable iff (!rst_n || dp_flush)
        (m_rd_valid && !s_rd_ready) |=> (m_rd_valid && $stable(
        m_rd_word
    ));
  endproperty
  a_read_stable :
  assert property (p_read_stable)
  else $error("wp_sova: read request changed before it was accepted");

  // Write offers hold until accepted
  property p_write_stable;
    @(posedge clk) disable iff (!rst_n || dp_flush)
        (m_wr_valid && !s_wr_ready) |=> (m_wr_valid && $stable(
        m_wr_word
    ) && $stable(
        m_wr_data
    ));
  endproperty
  a_write_stable :
  assert property (p_write_stable)
  else $error("wp_sova: write offer changed before it was accepted");

  // At most two reads in flight
  property p_outstanding;
    @(posedge clk) disable iff (!rst_n) (outstanding_reg <= 2'd2) &&
        !(outstanding_reg == 2'd2 && m_rd_valid && s_rd_ready);
  endproperty
  a_outstanding :
  assert property (p_outstanding)
  else $error("wp_sova: more than two reads in flight");

  // Responses only answer requests
  property p_response_expected;
    @(posedge clk) disable iff (!rst_n) s_rsp_valid |-> (outstanding_reg != 2'd0);
  endproperty
  a_response_expected :
  assert property (p_response_expected)
  else $error("wp_sova: response without a read in flight");

  // Word buffers never overflow
  property p_buffers;
    @(posedge clk) disable iff (!rst_n) (in_count_reg <= 3'd4) && (out_count_reg <= 3'd4);
  endproperty
  a_buffers :
  assert property (p_buffers)
  else $error("wp_sova: word buffer overflow");

endmodule

bind wp_sova wp_sova_chk u_wp_sova_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .dp_flush       (dp_flush),
    .s_start        (s_start),
    .s_slot         (s_slot),
    .s_first_step   (s_first_step),
    .s_out_start    (s_out_start),
    .s_first_window (s_first_window),
    .start_state_reg(start_state_reg),
    .m_rd_valid     (m_rd_valid),
    .s_rd_ready     (s_rd_ready),
    .m_rd_word      (m_rd_word),
    .s_rsp_valid    (s_rsp_valid),
    .m_wr_valid     (m_wr_valid),
    .s_wr_ready     (s_wr_ready),
    .m_wr_word      (m_wr_word),
    .m_wr_data      (m_wr_data),
    .outstanding_reg(u_in.outstanding_reg),
    .in_count_reg   (u_in.in_count_reg),
    .out_count_reg  (u_out.out_count_reg),
    .advance        (advance),
    .feed_valid_reg (feed_valid_reg),
    .feed_enables   (ddnp_side_in[31:0]),
    .pm_out_valid   (pm_out_valid),
    .pm_out_bit     (pm_out_bit),
    .out_pos_reg    (u_out.out_pos_reg),
    .m_seam_valid   (m_seam_valid),
    .m_seam_state   (m_seam_state),
    .out_from_reg   (out_from_reg),
    .pmem_reg       (pmem_reg),
    .m_conflict     (m_conflict),
    .join_taken     (join_taken),
    .join_state     (s_carry_state)
);
