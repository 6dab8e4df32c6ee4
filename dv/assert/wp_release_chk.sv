// Release unit checker
`include "wp_defs.vh"

module wp_release_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   dp_flush,
    input logic                   rel_valid,
    input logic                   rel_ready,
    input logic                   rel_zero,
    input logic [ `WP_BIND_W-1:0] rel_bind,
    input logic                   rel_done,
    input logic                   rrd_valid,
    input logic                   rrd_ready,
    input logic [`WP_STORE_W-1:0] rrd_store,
    input logic [            9:0] rrd_addr,
    input logic [           63:0] m_axis_tdata,
    input logic                   m_axis_tlast,
    input logic [`WP_TUSER_W-1:0] m_axis_tuser,
    input logic                   m_axis_tvalid,
    input logic                   m_axis_tready,
    input logic [            3:0] rsp_count_reg,
    input logic [            3:0] rsp_credit_reg,
    input logic [            3:0] out_count_reg,
    input logic [            3:0] out_credit_reg,
    input logic                   beat_valid_reg,
    input logic                   out_pop,
    input logic                   job_active_reg
);

  localparam int FIFO_DEPTH = 8;

  // TVALID is low in reset
  a_tvalid_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);

  // Payload holds while the sink stalls
  a_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata) &&
      $stable(m_axis_tlast) && $stable(m_axis_tuser));

  // Read request holds until accepted
  a_rrd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rrd_valid && !rrd_ready |=> rrd_valid && $stable(rrd_addr) && $stable(rrd_store));

  // Done marks the accepted TLAST beat
  a_done_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_done == (m_axis_tvalid && m_axis_tready && m_axis_tlast));

  // One job at a time
  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rel_ready == !job_active_reg);

  // FIFO bounds
  a_rsp_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_count_reg <= FIFO_DEPTH && rsp_credit_reg <= FIFO_DEPTH &&
      rsp_count_reg + rsp_credit_reg <= FIFO_DEPTH);

  a_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_count_reg <= FIFO_DEPTH && out_credit_reg <= FIFO_DEPTH &&
      out_count_reg + out_credit_reg <= FIFO_DEPTH);

  a_out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(beat_valid_reg && out_count_reg == FIFO_DEPTH && !out_pop));

  // Packet length and status per job
  int unsigned          expected_beats;
  int unsigned          beat_count;
  bit                   in_packet;
  logic [`WP_TUSER_W-1:0] first_user;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= 0;
      in_packet  <= 1'b0;
    end else begin
      if (rel_valid && rel_ready) begin
        expected_beats <= rel_bind[`WP_B_SIZE4K_BIT] ? 512 : 64;
        beat_count     <= 0;
        in_packet      <= 1'b0;
      end
      if (m_axis_tvalid && m_axis_tready) begin
        beat_count <= m_axis_tlast ? 0 : beat_count + 1;
        in_packet  <= !m_axis_tlast;
        if (!in_packet) first_user <= m_axis_tuser;
      end
    end
  end

  a_packet_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready |-> m_axis_tlast == (beat_count + 1 == expected_beats));

  // Status holds except the invalid flag, which only rises, and a flushed outcome
  a_status_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && in_packet |->
      m_axis_tuser[`WP_TUSER_W-1:`WP_TU_INVALID_BIT+1] ==
          first_user[`WP_TUSER_W-1:`WP_TU_INVALID_BIT+1] &&
      m_axis_tuser[`WP_TU_INVALID_BIT-1:`WP_OUT_W] == first_user[`WP_TU_INVALID_BIT-1:`WP_OUT_W] &&
      (m_axis_tuser[`WP_TU_INVALID_BIT] || !first_user[`WP_TU_INVALID_BIT]) &&
      (m_axis_tuser[`WP_OUT_W-1:0] == first_user[`WP_OUT_W-1:0] ||
       m_axis_tuser[`WP_OUT_W-1:0] == `WP_OUT_FLUSHED));

  // Zero-payload jobs carry zero data
  bit zero_job;
  always_ff @(posedge clk) if (rel_valid && rel_ready) zero_job <= rel_zero;

  a_zero_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && zero_job |-> m_axis_tdata == 64'd0);

  wire unused_flush = dp_flush;

endmodule

bind wp_release wp_release_chk u_wp_release_chk (.*);
