// Detector job picker checker
`include "wp_defs.vh"

module wp_det_jobs_chk #(
    parameter integer JOBS = 4
) (
    input wire            clk,
    input wire            rst_n,
    input wire [JOBS-1:0] eligible,
    input wire [     2:0] window_pick,
    input wire [JOBS-1:0] complete,
    input wire [     2:0] report_pick
);

  // Some job is always the oldest candidate
  a_window_found :
  assert property (@(posedge clk) disable iff (!rst_n) eligible != '0 |-> window_pick[2]);
  a_report_found :
  assert property (@(posedge clk) disable iff (!rst_n) complete != '0 |-> report_pick[2]);

  // The pick is a candidate
  a_window_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_pick[2] |-> eligible[window_pick[1:0]]);
  a_report_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_pick[2] |-> complete[report_pick[1:0]]);

endmodule

bind wp_det_jobs wp_det_jobs_chk u_wp_det_jobs_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .eligible   (eligible),
    .window_pick(window_pick),
    .complete   (complete),
    .report_pick(report_pick)
);
