// Detector job picker formal harness
`include "wp_defs.vh"

module wp_det_jobs_fv #(
    parameter integer JOBS = 4
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    job_fire,
    input wire [`WP_TU_SEQ_W-1:0] job_seq,
    input wire [        JOBS-1:0] job_valid_reg,
    input wire [`WP_TU_SEQ_W-1:0] job_seq_reg  [0:JOBS-1],
    input wire [        JOBS-1:0] eligible,
    input wire [             2:0] window_pick,
    input wire [        JOBS-1:0] complete,
    input wire [             2:0] report_pick
);

`ifdef FORMAL

  localparam integer SEQ_W = `WP_TU_SEQ_W;
  localparam integer SPREAD = 1 << (SEQ_W - 2);

  integer j;
  integer k;

  // Start in reset
  reg init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  always @(*) begin
    if (init_reg) assume (!rst_n);
  end

  // Circular distance of two sequence numbers
  function automatic [SEQ_W-1:0] distance;
    input [SEQ_W-1:0] a;
    input [SEQ_W-1:0] b;
    reg [SEQ_W-1:0] d;
    begin
      d = a - b;
      distance = d[SEQ_W-1] ? b - a : d;
    end
  endfunction

  // Keep the live jobs within a quarter of the sequence space of each other
  always @(*) begin
    if (rst_n && job_fire) begin
      for (j = 0; j < JOBS; j = j + 1) begin
        if (job_valid_reg[j]) assume (distance(job_seq, job_seq_reg[j]) < SPREAD);
      end
    end
  end

  // Describe oldest-first by the signed age difference, the lowest entry on a tie
  function automatic [2:0] reference_pick;
    input [JOBS-1:0] mask;
    input [JOBS*SEQ_W-1:0] seqs;
    integer a;
    integer b;
    reg beaten;
    reg signed [SEQ_W-1:0] ahead;
    begin
      reference_pick = 3'b000;
      for (a = 0; a < JOBS; a = a + 1) begin
        beaten = !mask[a];
        for (b = 0; b < JOBS; b = b + 1) begin
          ahead = seqs[a*SEQ_W+:SEQ_W] - seqs[b*SEQ_W+:SEQ_W];
          if (b != a && mask[b] && (ahead > 0 || (ahead == 0 && b < a))) beaten = 1'b1;
        end
        if (!beaten && !reference_pick[2]) reference_pick = {1'b1, a[1:0]};
      end
    end
  endfunction

  reg [JOBS*SEQ_W-1:0] seqs;

  always @(*) begin
    for (j = 0; j < JOBS; j = j + 1) seqs[j*SEQ_W+:SEQ_W] = job_seq_reg[j];
  end

  // Check both picks against the description
  always @(*) begin
    if (rst_n) begin
      for (j = 0; j < JOBS; j = j + 1) begin
        for (k = 0; k < JOBS; k = k + 1) begin
          if (job_valid_reg[j] && job_valid_reg[k])
            assert (distance(job_seq_reg[j], job_seq_reg[k]) < SPREAD);
        end
      end
      a_window_pick : assert (window_pick == reference_pick(eligible, seqs));
      a_report_pick : assert (report_pick == reference_pick(complete, seqs));
    end
  end

  // Reach picks among several candidates
  always @(posedge clk) begin
    if (rst_n) begin
      c_window_three : cover ((eligible[0] + eligible[1] + eligible[2] + eligible[3]) >= 3);
      c_window_wrap : cover (window_pick[2] && eligible[0] && eligible[1] &&
                             job_seq_reg[0] > job_seq_reg[1] && window_pick[1:0] == 2'd0);
      c_report_two : cover (complete[0] + complete[1] + complete[2] + complete[3] >= 2);
    end
  end

`endif

endmodule

bind wp_det_jobs wp_det_jobs_fv u_wp_det_jobs_fv (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_fire     (job_fire),
    .job_seq      (job_seq),
    .job_valid_reg(job_valid_reg),
    .job_seq_reg  (job_seq_reg),
    .eligible     (eligible),
    .window_pick  (window_pick),
    .complete     (complete),
    .report_pick  (report_pick)
);
