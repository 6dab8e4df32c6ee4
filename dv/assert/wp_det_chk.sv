// Detector array checker
`include "wp_defs.vh"

module wp_det_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  dp_flush,
    input logic                  job_valid,
    input logic                  job_ready,
    input logic [`WP_SLOT_W-1:0] job_slot,
    input logic                  det_cancel,
    input logic                  det_cancel_done,
    input logic                  cancel_pending_reg,
    input logic                  job_done_valid,
    input logic [           3:0] det_lowrel_inc,
    input logic [           3:0] job_valid_reg,
    input logic [           7:0] eng_start_reg,
    input logic [           7:0] eng_busy,
    input logic [           7:0] eng_active_reg,
    input logic [           7:0] eng_conflict,
    input logic [`WP_SLOT_W-1:0] job_done_slot,
    input logic [`WP_SLOT_W-1:0] det_cancel_slot,
    input logic [           7:0] dwr_valid,
    input logic [           7:0] dwr_ready,
    input logic [`WP_SLOT_W*8-1:0] dwr_slot
);

  // Job offers hold until accepted
  property p_job_stable;
    @(posedge clk) disable iff (!rst_n || dp_flush)
        (job_valid && !job_ready) |=> (job_valid && $stable(
        job_slot
    ));
  endproperty
  a_job_stable :
  assert property (p_job_stable)
  else $error("wp_det: job offer withdrawn or changed before acceptance");

  // A cancel done answers a cancel
  property p_cancel_done;
    @(posedge clk) disable iff (!rst_n || dp_flush) $past(
        rst_n
    ) && det_cancel_done |-> $past(
        cancel_pending_reg
    );
  endproperty
  a_cancel_done :
  assert property (p_cancel_done)
  else $error("wp_det: cancel done without a cancel");

  // One cancel at a time
  property p_cancel_single;
    @(posedge clk) disable iff (!rst_n || dp_flush) det_cancel |-> !cancel_pending_reg;
  endproperty
  a_cancel_single :
  assert property (p_cancel_single)
  else $error("wp_det: cancel while another cancel is running");

  // A finished job was held
  property p_done_held;
    @(posedge clk) disable iff (!rst_n || dp_flush) $past(
        rst_n
    ) && job_done_valid |-> $past(
        |job_valid_reg
    );
  endproperty
  a_done_held :
  assert property (p_done_held)
  else $error("wp_det: job done without a job");

  // Windows go only to idle engines
  property p_start_idle;
    @(posedge clk) disable iff (!rst_n || dp_flush) (eng_start_reg & eng_busy) == 8'd0;
  endproperty
  a_start_idle :
  assert property (p_start_idle)
  else $error("wp_det: window handed to a busy engine");

  // Each engine adds at most one low-reliability LLR per cycle
  property p_lowrel;
    @(posedge clk) disable iff (!rst_n) det_lowrel_inc <= 4'd8;
  endproperty
  a_lowrel :
  assert property (p_lowrel)
  else $error("wp_det: low-reliability count above the engine count");

  // Seams never conflict
  property p_seam;
    @(posedge clk) disable iff (!rst_n) eng_conflict == 8'd0;
  endproperty
  a_seam :
  assert property (p_seam)
  else $error("wp_det: seam conflict");

  // Started engines are tracked
  property p_started_active;
    @(posedge clk) disable iff (!rst_n || dp_flush) |eng_start_reg |-> ((eng_start_reg & ~eng_active_reg) == 8'd0);
  endproperty
  a_started_active :
  assert property (p_started_active)
  else $error("wp_det: started engine not marked active");

  // Follow each engine word from acceptance until the write ready returns,
  // which the buffer raises in the cycle in which it writes the word
  logic [           7:0] wr_waiting;
  logic [`WP_SLOT_W-1:0] wr_waiting_slot[8];
  logic [`WP_SLOT_W-1:0] cancel_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_waiting <= '0;
    end else begin
      for (int e = 0; e < 8; e++) begin
        if (dwr_valid[e] && dwr_ready[e]) begin
          wr_waiting[e] <= 1'b1;
          wr_waiting_slot[e] <= dwr_slot[e*`WP_SLOT_W+:`WP_SLOT_W];
        end else if (dwr_ready[e]) begin
          wr_waiting[e] <= 1'b0;
        end
      end
    end
    if (det_cancel && !cancel_pending_reg) cancel_slot <= det_cancel_slot;
  end

  // Mark the slots with a word accepted in this cycle or not yet written
  logic [`WP_SLOTS-1:0] slot_unwritten;

  always_comb begin
    slot_unwritten = '0;
    for (int e = 0; e < 8; e++) begin
      if (dwr_valid[e] && dwr_ready[e]) slot_unwritten[dwr_slot[e*`WP_SLOT_W+:`WP_SLOT_W]] = 1'b1;
      if (wr_waiting[e] && !dwr_ready[e]) slot_unwritten[wr_waiting_slot[e]] = 1'b1;
    end
  end

  // A pass ends, a cancel is answered and a job is taken only once every word
  // of the slot is written, so a read of the slot after the report sees them all
  property p_done_written;
    @(posedge clk) disable iff (!rst_n) job_done_valid |-> !slot_unwritten[job_done_slot];
  endproperty
  a_done_written :
  assert property (p_done_written)
  else $error("wp_det: pass of slot %0d reported with a word not yet written", job_done_slot);

  property p_cancel_written;
    @(posedge clk) disable iff (!rst_n) det_cancel_done |-> !slot_unwritten[cancel_slot];
  endproperty
  a_cancel_written :
  assert property (p_cancel_written)
  else $error("wp_det: cancel of slot %0d answered with a word not yet written", cancel_slot);

  property p_job_written;
    @(posedge clk) disable iff (!rst_n) job_valid && job_ready |-> !slot_unwritten[job_slot];
  endproperty
  a_job_written :
  assert property (p_job_written)
  else $error("wp_det: job of slot %0d taken with a word not yet written", job_slot);

endmodule

bind wp_det wp_det_chk u_wp_det_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .dp_flush          (dp_flush),
    .job_valid         (job_valid),
    .job_ready         (job_ready),
    .job_slot          (job_slot),
    .det_cancel        (det_cancel),
    .det_cancel_done   (det_cancel_done),
    .cancel_pending_reg(u_jobs.cancel_pending_reg),
    .job_done_valid    (job_done_valid),
    .det_lowrel_inc    (det_lowrel_inc),
    .job_valid_reg     (u_jobs.job_valid_reg),
    .eng_start_reg     (eng_start_reg),
    .eng_busy          (eng_busy),
    .eng_active_reg    (eng_active_reg),
    .eng_conflict      (eng_conflict),
    .job_done_slot     (job_done_slot),
    .det_cancel_slot   (det_cancel_slot),
    .dwr_valid         (dwr_valid),
    .dwr_ready         (dwr_ready),
    .dwr_slot          (dwr_slot)
);
