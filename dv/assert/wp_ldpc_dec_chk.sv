// LDPC decoder checker
`include "wp_defs.vh"

module wp_ldpc_dec_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     dp_flush,
    input logic                     dec_start_valid,
    input logic                     dec_start_ready,
    input logic [   `WP_BIND_W-1:0] dec_bind,
    input logic                     dec_done_valid,
    input logic                     dld_valid,
    input logic                     dld_ready,
    input logic [   `WP_SLOT_W-1:0] dld_slot,
    input logic [    `WP_BLK_W-1:0] dld_block,
    input logic                     dld_rsp_valid,
    input logic [`WP_BLK_LLR_W-1:0] dld_rsp_data,
    input logic                     dext_valid,
    input logic                     dext_ready,
    input logic [   `WP_SLOT_W-1:0] dext_slot,
    input logic [    `WP_BLK_W-1:0] dext_block,
    input logic [`WP_BLK_LLR_W-1:0] dext_data,
    input logic                     ddec_valid,
    input logic                     ddec_ready,
    input logic [  `WP_STORE_W-1:0] ddec_store,
    input logic [    `WP_BLK_W-1:0] ddec_block,
    input logic [        `WP_Z-1:0] ddec_data,
    input logic [              2:0] state,
    input logic                     app_ren,
    input logic [              6:0] app_raddr,
    input logic                     app_wen,
    input logic [              6:0] app_waddr,
    input logic                     issue_iter,
    input logic                     head_valid,
    input logic [              6:0] head_col,
    input logic                     head_last,
    input logic [              5:0] head_pos,
    input logic [              2:0] head_layer,
    input logic                     read_flush,
    input logic                     write_en,
    input logic [              6:0] write_col,
    input logic                     write_clear,
    input logic                     ho_valid,
    input logic                     layer_active,
    input logic [              6:0] wb_used,
    input logic                     message_ren,
    input logic                     message_wen,
    input logic [              2:0] message_raddr,
    input logic [              2:0] message_waddr,
    input logic [              2:0] final_count,
    input logic [              2:0] edge_count,
    input logic                     sign_ren,
    input logic [              8:0] sign_raddr,
    input logic                     sign_wen,
    input logic [              8:0] sign_waddr,
    input logic                     buffer_ren,
    input logic [              5:0] buffer_raddr,
    input logic                     buffer_wen,
    input logic [              5:0] buffer_waddr,
    input logic                     table_ren,
    input logic [              9:0] table_raddr,
    input logic                     table_wen,
    input logic [              9:0] table_waddr,
    input logic                     tbl_wr_valid,
    input logic [   `WP_TSEL_W-1:0] tbl_wr_sel,
    input logic                     tbl_wr_bank,
    input logic [  `WP_TADDR_W-1:0] tbl_wr_addr,
    input logic [   `WP_EDGE_IDX_W-1:0] head_edge,
    input logic                     head_error,
    input logic                     issue_sweep,
    input logic [`WP_TU_LOC_W-1:0]  dec_done_iters,
    input logic [`WP_TU_UNSAT_W-1:0] dec_done_unsat,
    input logic                     dec_done_conv,
    input logic                     final_valid,
    input logic [    `WP_BLK_W-1:0] final_block,
    input logic [`WP_Z*`WP_APP_W-1:0] final_app,
    input logic [             31:0] tbl_wr_data,
    input logic [    `WP_NB_MAX-1:0] covered,
    input logic                     final_zero_valid,
    input logic                     count_valid,
    input logic [              8:0] count_value,
    // Registered control copies of the macros
    input logic [              6:0] app_ren_copies,
    input logic [             48:0] app_raddr_copies,
    input logic [              6:0] app_wen_copies,
    input logic [             48:0] app_waddr_copies,
    input logic [              2:0] sign_ren_copies,
    input logic [             26:0] sign_raddr_copies,
    input logic [              2:0] sign_wen_copies,
    input logic [             26:0] sign_waddr_copies,
    input logic [             16:0] message_ren_copies,
    input logic [             50:0] message_raddr_copies,
    input logic [             16:0] message_wen_copies,
    input logic [             50:0] message_waddr_copies,
    input logic [              7:0] buffer_ren_copies,
    input logic [             47:0] buffer_raddr_copies,
    input logic [              7:0] buffer_wen_copies,
    input logic [             47:0] buffer_waddr_copies
);

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_LOAD = 3'd1;
  localparam logic [2:0] ST_ITER = 3'd2;
  localparam logic [2:0] ST_SWEEP = 3'd4;
  localparam int COLS = `WP_NB_MAX;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || dp_flush);

  // Valid/ready handshakes hold valid and payload until taken
  a_dld_hold :
  assert property (dld_valid && !dld_ready |=> dld_valid && $stable(dld_slot) && $stable(dld_block))
  else $error("wp_ldpc_dec: load request dropped or changed before it was taken");

  a_dext_hold :
  assert property (dext_valid && !dext_ready |=> dext_valid && $stable(
      dext_slot
  ) && $stable(
      dext_block
  ) && $stable(
      dext_data
  ))
  else $error("wp_ldpc_dec: extrinsic write dropped or changed before it was taken");

  a_ddec_hold :
  assert property (ddec_valid && !ddec_ready |=> ddec_valid && $stable(
      ddec_store
  ) && $stable(
      ddec_block
  ) && $stable(
      ddec_data
  ))
  else $error("wp_ldpc_dec: decision write dropped or changed before it was taken");

  // One decode at a time, one done pulse per decode
  a_start_once :
  assert property (dec_start_valid && dec_start_ready |=> !dec_start_ready)
  else $error("wp_ldpc_dec: start taken while a decode is in progress");

  a_done_pulse :
  assert property (dec_done_valid |=> !dec_done_valid)
  else $error("wp_ldpc_dec: done pulse longer than one cycle");

  a_done_idle :
  assert property (dec_done_valid |-> state == ST_IDLE)
  else $error("wp_ldpc_dec: done pulse outside idle");

  // Binding limits of the edge lists
  a_bind_limits :
  assert property (dec_start_valid && dec_start_ready |->
                   dec_bind[`WP_B_MB_LSB+:`WP_MB_W] >= 3 &&
                   dec_bind[`WP_B_MB_LSB+:`WP_MB_W] <= `WP_MB_MAX &&
                   dec_bind[`WP_B_NB_LSB+:`WP_NB_W] <= `WP_NB_MAX &&
                   dec_bind[`WP_B_MB_LSB+:`WP_MB_W] < dec_bind[`WP_B_NB_LSB+:`WP_NB_W])
  else $error("wp_ldpc_dec: binding outside the code limits");

  // Edge-list rules, rebuilt from the issued edges and the table bus
  logic [`WP_NB_W-1:0] bound_blocks;
  logic [`WP_MB_W-1:0] bound_layers;
  logic [`WP_B_PPER_W-1:0] bound_period;
  logic bound_bank;
  bit [127:0] layer_columns;
  bit list_error;
  int last_written[2] = '{-1, -1};
  bit [`WP_EDGE_COL_W-1:0] table_column[2][`WP_EDGE_MAX];
  bit table_end[2][`WP_EDGE_MAX];

  always_ff @(posedge clk) begin
    if (dec_start_valid && dec_start_ready) begin
      bound_blocks <= dec_bind[`WP_B_NB_LSB+:`WP_NB_W];
      bound_layers <= dec_bind[`WP_B_MB_LSB+:`WP_MB_W];
      bound_period <= dec_bind[`WP_B_PPER_LSB+:`WP_B_PPER_W];
      bound_bank   <= dec_bind[`WP_B_EBANK_BIT];
    end
  end

  // Table contents survive reset, so the record of the entries written does too
  always_ff @(posedge clk) begin
    if (tbl_wr_valid && tbl_wr_sel == `WP_TSEL_EDGE && tbl_wr_addr < `WP_EDGE_MAX) begin
      last_written[tbl_wr_bank] <= int'(tbl_wr_addr);
      table_column[tbl_wr_bank][tbl_wr_addr] <= tbl_wr_data[`WP_TEDGE_COL_LSB+:`WP_EDGE_COL_W];
      table_end[tbl_wr_bank][tbl_wr_addr] <= tbl_wr_data[`WP_TEDGE_END_BIT];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush || (dec_start_valid && dec_start_ready) || read_flush) begin
      layer_columns <= '0;
    end else if (issue_iter) begin
      if (head_last) layer_columns <= '0;
      else layer_columns[head_col] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (dec_start_valid && dec_start_ready)) list_error <= 1'b0;
    else if ((state == ST_ITER || state == ST_SWEEP) && head_valid && head_error) list_error <= 1'b1;
  end

  a_layer_edges :
  assert property (issue_iter && !head_last |-> head_pos != 6'd63)
  else $error("wp_ldpc_dec: layer with more than 64 edges");

  a_layer_two_edges :
  assert property (issue_iter && head_last |-> head_pos != 6'd0)
  else $error("wp_ldpc_dec: layer of one edge");

  a_column_bound :
  assert property (issue_iter || issue_sweep |-> head_col < bound_blocks)
  else $error("wp_ldpc_dec: edge of column %0d issued with NB %0d", head_col, bound_blocks);

  a_column_once :
  assert property (issue_iter |-> !layer_columns[head_col])
  else $error("wp_ldpc_dec: column %0d issued twice in one layer", head_col);

  a_within_list :
  assert property (issue_iter || issue_sweep |->
                   last_written[bound_bank] < 0 || int'(head_edge) <= last_written[bound_bank])
  else $error("wp_ldpc_dec: edge %0d issued beyond the last entry written (%0d)", head_edge,
              last_written[bound_bank]);

  a_error_no_issue :
  assert property (head_valid && head_error |-> !issue_iter && !issue_sweep)
  else $error("wp_ldpc_dec: an entry flagged as a list error was issued");

  a_error_reload :
  assert property ((state == ST_ITER || state == ST_SWEEP) && head_valid && head_error |=>
                   state == ST_LOAD)
  else $error("wp_ldpc_dec: a list error did not end the decode at once");

  a_error_report :
  assert property (dec_done_valid && list_error |->
                   dec_done_unsat == '1 && dec_done_iters == '0 && !dec_done_conv)
  else $error("wp_ldpc_dec: list error reported as unsat %0d iterations %0d", dec_done_unsat,
              dec_done_iters);

  // A converged decode reads no zero APP value in its final pass. Pad lanes load +255 and
  // never reach zero, so every lane of every block is checked.
  function automatic int zero_lane(logic [`WP_Z*`WP_APP_W-1:0] word);
    for (int lane = 0; lane < `WP_Z; lane++) begin
      if (word[lane*`WP_APP_W+:`WP_APP_W] == '0) return lane;
    end
    return -1;
  endfunction

  int final_zeros;
  int final_zero_first;

  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush || (dec_start_valid && dec_start_ready)) begin
      final_zeros      <= 0;
      final_zero_first <= -1;
    end else if (final_valid && zero_lane(final_app) >= 0) begin
      final_zeros <= final_zeros + 1;
      if (final_zeros == 0) final_zero_first <= int'(final_block) * `WP_Z + zero_lane(final_app);
    end
  end

  a_converged_nonzero :
  assert property (dec_done_valid && dec_done_conv |-> final_zeros == 0)
  else
    $error("wp_ldpc_dec: converged decode with a zero APP value in %0d final blocks, first at bit %0d",
           final_zeros, final_zero_first);

  // Columns that the first MB layers of a list name, where the list ends at the
  // entry after the one written last. Every other column lies in no check row.
  function automatic bit [127:0] named_columns(bit bank, int layers);
    bit [127:0] columns = '0;
    int ends = 0;
    for (int entry = 0; entry <= last_written[bank] && ends < layers; entry++) begin
      columns[table_column[bank][entry]] = 1'b1;
      ends += int'(table_end[bank][entry]);
    end
    return columns;
  endfunction

  // Column of a media block, from the codeword layout
  function automatic int block_column(int block, int blocks, int layers, int period);
    int systematic = 0;
    int parity = 0;
    int since_parity = 0;
    int column = 0;
    for (int index = 0; index <= block; index++) begin
      if (parity < layers &&
          ((period != 0 && since_parity == period) || systematic == blocks - layers)) begin
        column = blocks - layers + parity;
        parity++;
        since_parity = 0;
      end else begin
        column = systematic;
        systematic++;
        since_parity++;
      end
    end
    return column;
  endfunction

  // Record the columns of the issued edges, the unsatisfied rows of the syndrome pass
  // and the final-pass blocks with a zero value in a column that no issued edge named
  bit [127:0] issued_columns;
  int sweep_rows;
  int uncovered_zeros;
  int final_column;

  assign final_column = block_column(int'(final_block), int'(bound_blocks), int'(bound_layers),
                                     int'(bound_period));

  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush || (dec_start_valid && dec_start_ready)) begin
      issued_columns  <= '0;
      sweep_rows      <= 0;
      uncovered_zeros <= 0;
    end else begin
      if (issue_iter || issue_sweep) issued_columns[head_col] <= 1'b1;
      if (state == ST_SWEEP && count_valid) sweep_rows <= sweep_rows + int'(count_value);
      if (final_valid && zero_lane(final_app) >= 0 && !issued_columns[final_column])
        uncovered_zeros <= uncovered_zeros + 1;
    end
  end

  a_coverage_complete :
  assert property (final_valid && !list_error |->
                   issued_columns == named_columns(bound_bank, int'(bound_layers)))
  else $error("wp_ldpc_dec: final pass with the issued columns not those of the first %0d layers",
              bound_layers);

  a_coverage_register :
  assert property (final_valid |-> covered == issued_columns[`WP_NB_MAX-1:0])
  else $error("wp_ldpc_dec: coverage register differs from the columns of the issued edges");

  a_unsat_count :
  assert property (dec_done_valid && !list_error |->
                   int'(dec_done_unsat) == sweep_rows + uncovered_zeros)
  else $error("wp_ldpc_dec: unsat %0d, expected %0d rows plus %0d uncovered columns with a zero",
              dec_done_unsat, sweep_rows, uncovered_zeros);

  a_conv_count :
  assert property (dec_done_valid |-> dec_done_conv == (!list_error && dec_done_unsat == '0))
  else $error("wp_ldpc_dec: converged %0d with unsat %0d", dec_done_conv, dec_done_unsat);

  // The zero flags of the last block are counted by the done pulse
  a_zero_counted :
  assert property (dec_done_valid |-> !final_zero_valid)
  else $error("wp_ldpc_dec: done pulse with a final-pass zero flag not yet counted");

  a_unsat_marker :
  assert property (dec_done_valid && !list_error |-> dec_done_unsat != '1)
  else $error("wp_ldpc_dec: list error value reported for a decode without a list error");

  // Load responses only for requests in flight. A flush ends every load taken up
  // to its cycle, and none of them is answered after it, so the count restarts.
  int outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush) outstanding <= 0;
    else outstanding <= outstanding + int'(dld_valid && dld_ready) - int'(dld_rsp_valid);
  end

  a_response_expected :
  assert property (dld_rsp_valid |-> outstanding > 0 || (dld_valid && dld_ready))
  else $error("wp_ldpc_dec: load response with no request in flight");

  // The load negates parity lanes, which is exact only within -31..+31
  function automatic bit llr_in_range(logic [`WP_BLK_LLR_W-1:0] data);
    for (int lane = 0; lane < `WP_Z; lane++) begin
      if (data[lane*`WP_LLR_W+:`WP_LLR_W] == 6'h20) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_load_range :
  assert property (dld_rsp_valid |-> llr_in_range(dld_rsp_data))
  else $error("wp_ldpc_dec: load response holds the LLR -32");

  // APP memory never reads and writes one column in one cycle
  a_app_collision :
  assert property (!(app_ren && app_wen && app_raddr == app_waddr))
  else $error("wp_ldpc_dec: APP read and write of column %0d in one cycle", app_raddr);

  // Every column read in the layer loop is written back before it is read again
  bit [COLS-1:0] awaiting_write;

  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush || write_clear) begin
      awaiting_write <= '0;
    end else begin
      if (issue_iter) awaiting_write[head_col] <= 1'b1;
      if (write_en) awaiting_write[write_col] <= 1'b0;
    end
  end

  a_read_after_write :
  assert property (issue_iter |-> !awaiting_write[head_col])
  else $error("wp_ldpc_dec: column %0d read before its write-back landed", head_col);

  a_write_expected :
  assert property (write_en |-> awaiting_write[write_col])
  else $error("wp_ldpc_dec: write-back of column %0d with no read before it", write_col);

  // A waiting edge always moves within a few layers (a column listed twice in one layer never does)
  int stalled_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush || state != ST_ITER || !head_valid || issue_iter) stalled_cycles <= 0;
    else stalled_cycles <= stalled_cycles + 1;
  end

  a_stall_bound :
  assert property (stalled_cycles < 512)
  else $error("wp_ldpc_dec: edge at issue stalled for 512 cycles, column %0d", head_col);

  a_issue_in_loop :
  assert property (issue_iter |-> state == ST_ITER)
  else $error("wp_ldpc_dec: layer read outside the iteration state");

  // The held layer is not replaced while its write-back runs
  a_handover_free :
  assert property (ho_valid |-> !layer_active)
  else $error("wp_ldpc_dec: layer handed over while the previous one is still written back");

  a_buffer_bound :
  assert property (wb_used <= 7'd64)
  else $error("wp_ldpc_dec: write-back buffer over its depth");

  // A layer's messages are read only after its previous update has been stored
  bit [`WP_MB_MAX-1:0] message_due;

  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush || read_flush) begin
      message_due <= '0;
    end else begin
      if (issue_iter && head_last) message_due[head_layer] <= 1'b1;
      if (message_wen) message_due[message_waddr] <= 1'b0;
    end
  end

  a_message_order :
  assert property (message_ren |-> !message_due[message_raddr])
  else
    $error("wp_ldpc_dec: messages of layer %0d read before their update was stored", message_raddr);

  a_message_collision :
  assert property (!(message_ren && message_wen && message_raddr == message_waddr))
  else $error("wp_ldpc_dec: check messages of layer %0d read while written", message_raddr);

  a_sign_collision :
  assert property (!(sign_ren && sign_wen && sign_raddr == sign_waddr))
  else $error("wp_ldpc_dec: message signs of edge %0d read while written", sign_raddr);

  a_buffer_collision :
  assert property (!(buffer_ren && buffer_wen && buffer_raddr == buffer_waddr))
  else $error("wp_ldpc_dec: write-back entry %0d read while written", buffer_raddr);

  a_table_collision :
  assert property (!(table_ren && table_wen && table_raddr == table_waddr))
  else $error("wp_ldpc_dec: edge-list entry %0d read while written", table_raddr);

  a_edge_bound :
  assert property (edge_count <= 3'd4)
  else $error("wp_ldpc_dec: edge prefetch queue over its depth");

  a_final_bound :
  assert property (final_count <= 3'd6)
  else $error("wp_ldpc_dec: final pass queue over its depth");

  // Every macro column group sees the same controls. The simulation model of the
  // wrapper reads only the first copy, so a copy that differs would go unseen.
  a_app_copies :
  assert property (app_ren_copies == {7{app_ren_copies[0]}} &&
                   app_wen_copies == {7{app_wen_copies[0]}} &&
                   (!app_ren_copies[0] || app_raddr_copies == {7{app_raddr_copies[6:0]}}) &&
                   (!app_wen_copies[0] || app_waddr_copies == {7{app_waddr_copies[6:0]}}))
  else $error("wp_ldpc_dec: APP control copies differ");

  a_sign_copies :
  assert property (sign_ren_copies == {3{sign_ren_copies[0]}} &&
                   sign_wen_copies == {3{sign_wen_copies[0]}} &&
                   (!sign_ren_copies[0] || sign_raddr_copies == {3{sign_raddr_copies[8:0]}}) &&
                   (!sign_wen_copies[0] || sign_waddr_copies == {3{sign_waddr_copies[8:0]}}))
  else $error("wp_ldpc_dec: message sign control copies differ");

  a_message_copies :
  assert property (message_ren_copies == {17{message_ren_copies[0]}} &&
                   message_wen_copies == {17{message_wen_copies[0]}} &&
                   (!message_ren_copies[0] ||
                    message_raddr_copies == {17{message_raddr_copies[2:0]}}) &&
                   (!message_wen_copies[0] ||
                    message_waddr_copies == {17{message_waddr_copies[2:0]}}))
  else $error("wp_ldpc_dec: check message control copies differ");

  a_buffer_copies :
  assert property (buffer_ren_copies == {8{buffer_ren_copies[0]}} &&
                   buffer_wen_copies == {8{buffer_wen_copies[0]}} &&
                   (!buffer_ren_copies[0] || buffer_raddr_copies == {8{buffer_raddr_copies[5:0]}}) &&
                   (!buffer_wen_copies[0] || buffer_waddr_copies == {8{buffer_waddr_copies[5:0]}}))
  else $error("wp_ldpc_dec: write-back buffer control copies differ");

  // Cases the tests must reach
  c_scoreboard_stall :
  cover property (state == ST_ITER && !issue_iter && head_last == 1'b0 && awaiting_write[head_col]);
  c_buffer_full :
  cover property (wb_used == 7'd64);
  c_back_to_back :
  cover property (dec_done_valid && dec_start_valid);
  c_output_stall :
  cover property (dext_valid && !dext_ready && ddec_valid && ddec_ready);
  c_list_error :
  cover property (dec_done_valid && list_error);
  c_final_zero :
  cover property (dec_done_valid && final_zeros != 0);
  c_uncovered_zero :
  cover property (dec_done_valid && !list_error && uncovered_zeros != 0);

endmodule

bind wp_ldpc_dec wp_ldpc_dec_chk u_wp_ldpc_dec_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .dp_flush       (dp_flush),
    .dec_start_valid(dec_start_valid),
    .dec_start_ready(dec_start_ready),
    .dec_bind       (dec_bind),
    .dec_done_valid (dec_done_valid),
    .dld_valid      (dld_valid),
    .dld_ready      (dld_ready),
    .dld_slot       (dld_slot),
    .dld_block      (dld_block),
    .dld_rsp_valid  (dld_rsp_valid),
    .dld_rsp_data   (dld_rsp_data),
    .dext_valid     (dext_valid),
    .dext_ready     (dext_ready),
    .dext_slot      (dext_slot),
    .dext_block     (dext_block),
    .dext_data      (dext_data),
    .ddec_valid     (ddec_valid),
    .ddec_ready     (ddec_ready),
    .ddec_store     (ddec_store),
    .ddec_block     (ddec_block),
    .ddec_data      (ddec_data),
    .state          (state_reg),
    .app_ren        (app_ren),
    .app_raddr      (app_raddr),
    .app_wen        (app_wen),
    .app_waddr      (app_waddr),
    .issue_iter     (issue_iter),
    .head_valid     (head_valid),
    .head_col       (head_col),
    .head_last      (head_last),
    .head_pos       (head_pos),
    .head_layer     (head_layer),
    .read_flush     (read_flush),
    .write_en       (write_en),
    .write_col      (write_col),
    .write_clear    (write_clear),
    .ho_valid       (ho_valid),
    .layer_active   (u_write.layer_active_reg),
    .wb_used        (wb_used_reg),
    .message_ren    (u_read.message_ren),
    .message_wen    (u_read.message_wen),
    .message_raddr  (u_read.message_raddr),
    .message_waddr  (u_read.message_waddr),
    .final_count    (u_final.count_reg),
    .edge_count     (u_edges.count_reg),
    .sign_ren       (u_read.u_signs.ren),
    .sign_raddr     (u_read.u_signs.raddr),
    .sign_wen       (u_read.u_signs.wen),
    .sign_waddr     (u_read.u_signs.waddr),
    .buffer_ren     (u_write.u_buffer.ren),
    .buffer_raddr   (u_write.u_buffer.raddr),
    .buffer_wen     (u_write.u_buffer.wen),
    .buffer_waddr   (u_write.u_buffer.waddr),
    .table_ren      (u_edges.u_table.ren),
    .table_raddr    (u_edges.u_table.raddr),
    .table_wen      (u_edges.u_table.wen),
    .table_waddr    (u_edges.u_table.waddr),
    .tbl_wr_valid   (tbl_wr_valid),
    .tbl_wr_sel     (tbl_wr_sel),
    .tbl_wr_bank    (tbl_wr_bank),
    .tbl_wr_addr    (tbl_wr_addr),
    .head_edge      (head_edge),
    .head_error     (head_error),
    .issue_sweep    (issue_sweep),
    .dec_done_iters (dec_done_iters),
    .dec_done_unsat (dec_done_unsat),
    .dec_done_conv  (dec_done_conv),
    .final_valid    (u_final.s_valid),
    .final_block    (u_final.s_block),
    .final_app      (u_final.s_app),
    .tbl_wr_data    (tbl_wr_data),
    .covered        (covered_reg),
    .final_zero_valid(u_final.zero_valid),
    .count_valid    (count_valid),
    .count_value    (count_value),
    .app_ren_copies      (app_ren_copies),
    .app_raddr_copies    (app_raddr_copies),
    .app_wen_copies      (app_wen_copies),
    .app_waddr_copies    (app_waddr_copies),
    .sign_ren_copies     (u_read.u_signs.ren),
    .sign_raddr_copies   (u_read.u_signs.raddr),
    .sign_wen_copies     (u_read.u_signs.wen),
    .sign_waddr_copies   (u_read.u_signs.waddr),
    .message_ren_copies  (u_read.u_messages.ren),
    .message_raddr_copies(u_read.u_messages.raddr),
    .message_wen_copies  (u_read.u_messages.wen),
    .message_waddr_copies(u_read.u_messages.waddr),
    .buffer_ren_copies   (u_write.u_buffer.ren),
    .buffer_raddr_copies (u_write.u_buffer.raddr),
    .buffer_wen_copies   (u_write.u_buffer.wen),
    .buffer_waddr_copies (u_write.u_buffer.waddr)
);
