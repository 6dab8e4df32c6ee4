// Waipu-RDC read/write channel core
`include "wp_defs.vh"

module wp_top (
    input wire clk,
    input wire rst_n,

    input wire [`WP_ADC_BUS_W-1:0] adc_data,
    input wire                     rgate,
    input wire                     wgate,

    output wire [           63:0] m_axis_tdata,
    output wire                   m_axis_tlast,
    output wire [`WP_TUSER_W-1:0] m_axis_tuser,
    output wire                   m_axis_tvalid,
    input  wire                   m_axis_tready,

    input  wire [63:0] s_axis_tdata,
    input  wire        s_axis_tlast,
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,

    input  wire        wphy_pull,
    output wire        wphy_valid,
    output wire [ 3:0] wphy_nrz,
    output wire [11:0] wphy_precomp,

    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [15:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    output wire irq
);

  localparam integer NE = `WP_ENGINES;

  // Settings and control
  wire [                 `WP_FECFG_W-1:0] fe_cfg;
  wire [                  `WP_BIND_W-1:0] zone_bind;
  wire [                  `WP_TUNE_W-1:0] retry_tune;
  wire                                    hold_en;
  wire                                    dp_flush;
  wire                                    sch_cmd_valid;
  wire [                  `WP_SCMD_W-1:0] sch_cmd_op;
  wire                                    sch_cmd_done;
  wire                                    sch_cmd_ok;
  wire                                    sch_held;
  wire [                `WP_TU_SEQ_W-1:0] sch_held_seq;
  wire                                    sch_busy;
  wire [                             5:0] bank_use;
  wire [                   `WP_IRQ_W-1:0] sch_events;

  // Write-path control
  wire [                 `WP_WBIND_W-1:0] write_bind;
  wire [                            31:0] wr_status;
  wire [                `WP_WFAULT_W-1:0] wr_fault_set;
  wire [                             5:0] write_bank_use;
  wire [                             5:0] ctrl_bank_use;

  // Table load bus
  wire                                    tbl_wr_valid;
  wire [                  `WP_TSEL_W-1:0] tbl_wr_sel;
  wire                                    tbl_wr_bank;
  wire [                 `WP_TADDR_W-1:0] tbl_wr_addr;
  wire [                            31:0] tbl_wr_data;
  wire                                    tbl_open;
  wire [                  `WP_TSEL_W-1:0] tbl_open_sel;
  wire                                    tbl_open_bank;
  wire                                    tbl_dup_err;

  // Conditioning to interpolator
  wire [                  `WP_BEAT_W-1:0] cnd_data;
  wire [                   `WP_LANES-1:0] cnd_erase;
  wire                                    cnd_gate;

  // Interpolator and gain
  wire                                    ip_valid;
  wire [                  `WP_BEAT_W-1:0] ip_data;
  wire [                   `WP_LANES-1:0] ip_erase;
  wire                                    ip_gate;
  wire                                    ag_valid;
  wire [                  `WP_BEAT_W-1:0] ag_data;
  wire [                   `WP_LANES-1:0] ag_erase;
  wire                                    ag_gate;
  wire [                            11:0] agc_gain;

  // Equalizer
  wire                                    eq_valid;
  wire [                  `WP_BEAT_W-1:0] eq_data;
  wire [                  `WP_BEAT_W-1:0] eq_ideal;
  wire [                   `WP_LANES-1:0] eq_dec;
  wire [                   `WP_LANES-1:0] eq_erase;
  wire                                    eq_tone;
  wire                                    eq_gate;
  wire                                    eq_base_valid;
  wire [                  `WP_BASE_W-1:0] eq_base_error;

  // Timing loop
  wire [                   `WP_NCO_W-1:0] tl_adj;
  wire                                    tl_lock;
  wire                                    ip_zps_valid;
  wire [                            15:0] ip_zps_bit;
  wire [                   `WP_NCO_W-1:0] ip_zps_freq;
  wire [                            15:0] tl_freq;

  // Framing to buffer and scheduler
  wire                                    fe_beat_valid;
  wire [                  `WP_BEAT_W-1:0] fe_beat_data;
  wire [                   `WP_LANES-1:0] fe_beat_erase;
  wire [              `WP_BEAT_IDX_W-1:0] fe_beat_index;
  wire                                    fe_beat_last;
  wire                                    fe_done_valid;
  wire [                 `WP_FE_ST_W-1:0] fe_done_status;
  wire                                    fe_done_backup;
  wire                                    fe_done_ta;
  wire [                             3:0] fe_sync_err;
  wire                                    fe_lead;
  wire                                    fe_wr_en;
  wire [                  `WP_SLOT_W-1:0] fe_wr_slot;

  // Detector jobs
  wire                                    job_valid;
  wire                                    job_ready;
  wire [                  `WP_SLOT_W-1:0] job_slot;
  wire [                `WP_TU_SEQ_W-1:0] job_seq;
  wire                                    job_first;
  wire [                  `WP_BIND_W-1:0] job_bind;
  wire [`WP_SLOTS*(`WP_WORD_IDX_W+1)-1:0] slot_words;
  wire                                    res_active;
  wire [                  `WP_SLOT_W-1:0] res_slot;
  wire [                            15:0] res_cycles;
  wire                                    det_cancel;
  wire [                  `WP_SLOT_W-1:0] det_cancel_slot;
  wire                                    det_cancel_done;
  wire                                    job_done_valid;
  wire [                  `WP_SLOT_W-1:0] job_done_slot;
  wire [                             3:0] det_lowrel_inc;

  // Detector engines to buffer
  wire [                          NE-1:0] drd_valid;
  wire [                          NE-1:0] drd_ready;
  wire [               NE*`WP_SLOT_W-1:0] drd_slot;
  wire [           NE*`WP_WORD_IDX_W-1:0] drd_word;
  wire [                          NE-1:0] drd_rsp_valid;
  wire [              NE*`WP_DWORD_W-1:0] drd_rsp_data;
  wire [                          NE-1:0] dwr_valid;
  wire [                          NE-1:0] dwr_ready;
  wire [               NE*`WP_SLOT_W-1:0] dwr_slot;
  wire [           NE*`WP_WORD_IDX_W-1:0] dwr_word;
  wire [              NE*`WP_LWORD_W-1:0] dwr_data;

  // Decode jobs
  wire                                    dec_start_valid;
  wire                                    dec_start_ready;
  wire [                  `WP_SLOT_W-1:0] dec_slot;
  wire [                 `WP_STORE_W-1:0] dec_store;
  wire [                  `WP_BIND_W-1:0] dec_bind;
  wire                                    dec_stop;
  wire                                    dec_done_valid;
  wire                                    dec_done_conv;
  wire [                `WP_TU_LOC_W-1:0] dec_done_iters;
  wire [              `WP_TU_UNSAT_W-1:0] dec_done_unsat;
  wire [                            15:0] dec_done_stalls;
  wire [                            15:0] dec_iter_cycles;

  // Decoder to buffer
  wire                                    dld_valid;
  wire                                    dld_ready;
  wire [                  `WP_SLOT_W-1:0] dld_slot;
  wire [                   `WP_BLK_W-1:0] dld_block;
  wire                                    dld_rsp_valid;
  wire [               `WP_BLK_LLR_W-1:0] dld_rsp_data;
  wire                                    dext_valid;
  wire                                    dext_ready;
  wire [                  `WP_SLOT_W-1:0] dext_slot;
  wire [                   `WP_BLK_W-1:0] dext_block;
  wire [               `WP_BLK_LLR_W-1:0] dext_data;
  wire                                    ddec_valid;
  wire                                    ddec_ready;
  wire [                 `WP_STORE_W-1:0] ddec_store;
  wire [                   `WP_BLK_W-1:0] ddec_block;
  wire [                       `WP_Z-1:0] ddec_data;

  // Release jobs and reads
  wire                                    rel_valid;
  wire                                    rel_ready;
  wire [                 `WP_STORE_W-1:0] rel_store;
  wire                                    rel_zero;
  wire [                  `WP_BIND_W-1:0] rel_bind;
  wire [                 `WP_TUSER_W-1:0] rel_status;
  wire                                    rel_done;
  wire                                    rrd_valid;
  wire                                    rrd_ready;
  wire [                 `WP_STORE_W-1:0] rrd_store;
  wire [              `WP_REL_ADDR_W-1:0] rrd_addr;
  wire                                    rrd_rsp_valid;
  wire [                            63:0] rrd_rsp_data;

  // Metrics
  wire                                    met_sec_valid;
  wire [               `WP_TU_GLOB_W-1:0] met_sec_glob;
  wire [                `WP_TU_LOC_W-1:0] met_sec_loc;
  wire                                    met_sec_fail;
  wire                                    met_sec_cut;
  wire                                    met_sec_overrun;
  wire [              `WP_TU_UNSAT_W-1:0] met_sec_unsat;
  wire                                    met_snap;
  wire [              `WP_MET_ADDR_W-1:0] met_rd_addr;
  wire [                            31:0] met_rd_data;

  // Control, registers and tables
  wp_ctrl u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq),
      .rgate        (rgate),
      .wgate        (wgate),
      .fe_cfg       (fe_cfg),
      .zone_bind    (zone_bind),
      .retry_tune   (retry_tune),
      .hold_en      (hold_en),
      .dp_flush     (dp_flush),
      .sch_cmd_valid(sch_cmd_valid),
      .sch_cmd_op   (sch_cmd_op),
      .sch_cmd_done (sch_cmd_done),
      .sch_cmd_ok   (sch_cmd_ok),
      .sch_held     (sch_held),
      .sch_held_seq (sch_held_seq),
      .sch_busy     (sch_busy),
      .bank_use     (ctrl_bank_use),
      .sch_events   (sch_events),
      .tbl_wr_valid (tbl_wr_valid),
      .tbl_wr_sel   (tbl_wr_sel),
      .tbl_wr_bank  (tbl_wr_bank),
      .tbl_wr_addr  (tbl_wr_addr),
      .tbl_wr_data  (tbl_wr_data),
      .tbl_open     (tbl_open),
      .tbl_open_sel (tbl_open_sel),
      .tbl_open_bank(tbl_open_bank),
      .tbl_dup_err  (tbl_dup_err),
      .met_snap     (met_snap),
      .met_rd_addr  (met_rd_addr),
      .met_rd_data  (met_rd_data),
      .write_bind   (write_bind),
      .wr_status    (wr_status),
      .wr_fault_set (wr_fault_set)
  );

  wp_metrics u_metrics (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_flush       (dp_flush),
      .eq_valid       (eq_valid),
      .eq_data        (eq_data),
      .eq_ideal       (eq_ideal),
      .eq_erase       (eq_erase),
      .eq_gate        (eq_gate),
      .fe_done_valid  (fe_done_valid),
      .fe_done_status (fe_done_status),
      .fe_done_backup (fe_done_backup),
      .fe_done_ta     (fe_done_ta),
      .fe_sync_err    (fe_sync_err),
      .tl_freq        (tl_freq),
      .agc_gain       (agc_gain),
      .det_lowrel_inc (det_lowrel_inc),
      .dec_done_valid (dec_done_valid),
      .dec_done_stalls(dec_done_stalls),
      .met_sec_valid  (met_sec_valid),
      .met_sec_glob   (met_sec_glob),
      .met_sec_loc    (met_sec_loc),
      .met_sec_fail   (met_sec_fail),
      .met_sec_cut    (met_sec_cut),
      .met_sec_overrun(met_sec_overrun),
      .met_sec_unsat  (met_sec_unsat),
      .met_snap       (met_snap),
      .met_rd_addr    (met_rd_addr),
      .met_rd_data    (met_rd_data)
  );

  // Read front end
  wp_cond u_cond (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_data     (adc_data),
      .rgate        (rgate),
      .fe_cfg       (fe_cfg),
      .eq_base_valid(eq_base_valid),
      .eq_base_error(eq_base_error),
      .cnd_data     (cnd_data),
      .cnd_erase    (cnd_erase),
      .cnd_gate     (cnd_gate)
  );

  wp_interp u_interp (
      .clk         (clk),
      .rst_n       (rst_n),
      .fe_cfg      (fe_cfg),
      .cnd_data    (cnd_data),
      .cnd_erase   (cnd_erase),
      .cnd_gate    (cnd_gate),
      .tl_adj      (tl_adj),
      .tl_lock     (tl_lock),
      .ip_valid    (ip_valid),
      .ip_data     (ip_data),
      .ip_erase    (ip_erase),
      .ip_gate     (ip_gate),
      .ip_zps_valid(ip_zps_valid),
      .ip_zps_bit  (ip_zps_bit),
      .ip_zps_freq (ip_zps_freq)
  );

  wp_agc u_agc (
      .clk     (clk),
      .rst_n   (rst_n),
      .fe_cfg  (fe_cfg),
      .ip_valid(ip_valid),
      .ip_data (ip_data),
      .ip_erase(ip_erase),
      .ip_gate (ip_gate),
      .eq_valid(eq_valid),
      .eq_data (eq_data),
      .eq_ideal(eq_ideal),
      .eq_erase(eq_erase),
      .eq_dec  (eq_dec),
      .eq_gate (eq_gate),
      .ag_valid(ag_valid),
      .ag_data (ag_data),
      .ag_erase(ag_erase),
      .ag_gate (ag_gate),
      .agc_gain(agc_gain)
  );

  wp_eq u_eq (
      .clk          (clk),
      .rst_n        (rst_n),
      .fe_cfg       (fe_cfg),
      .ag_valid     (ag_valid),
      .ag_data      (ag_data),
      .ag_erase     (ag_erase),
      .ag_gate      (ag_gate),
      .eq_valid     (eq_valid),
      .eq_data      (eq_data),
      .eq_ideal     (eq_ideal),
      .eq_dec       (eq_dec),
      .eq_erase     (eq_erase),
      .eq_tone      (eq_tone),
      .eq_gate      (eq_gate),
      .eq_base_valid(eq_base_valid),
      .eq_base_error(eq_base_error)
  );

  wp_timing_loop u_timing_loop (
      .clk         (clk),
      .rst_n       (rst_n),
      .fe_cfg      (fe_cfg),
      .eq_valid    (eq_valid),
      .eq_data     (eq_data),
      .eq_ideal    (eq_ideal),
      .eq_erase    (eq_erase),
      .eq_dec      (eq_dec),
      .eq_gate     (eq_gate),
      .ip_zps_valid(ip_zps_valid),
      .ip_zps_bit  (ip_zps_bit),
      .ip_zps_freq (ip_zps_freq),
      .tl_adj      (tl_adj),
      .tl_lock     (tl_lock),
      .tl_freq     (tl_freq)
  );

  wp_frame u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .fe_cfg        (fe_cfg),
      .eq_valid      (eq_valid),
      .eq_data       (eq_data),
      .eq_dec        (eq_dec),
      .eq_erase      (eq_erase),
      .eq_tone       (eq_tone),
      .eq_gate       (eq_gate),
      .fe_beat_valid (fe_beat_valid),
      .fe_beat_data  (fe_beat_data),
      .fe_beat_erase (fe_beat_erase),
      .fe_beat_index (fe_beat_index),
      .fe_beat_last  (fe_beat_last),
      .fe_done_valid (fe_done_valid),
      .fe_done_status(fe_done_status),
      .fe_done_backup(fe_done_backup),
      .fe_done_ta    (fe_done_ta),
      .fe_sync_err   (fe_sync_err),
      .fe_lead       (fe_lead)
  );

  // Back end
  wp_sched u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .rgate          (rgate),
      .zone_bind      (zone_bind),
      .retry_tune     (retry_tune),
      .hold_en        (hold_en),
      .dp_flush       (dp_flush),
      .sch_cmd_valid  (sch_cmd_valid),
      .sch_cmd_op     (sch_cmd_op),
      .sch_cmd_done   (sch_cmd_done),
      .sch_cmd_ok     (sch_cmd_ok),
      .sch_held       (sch_held),
      .sch_held_seq   (sch_held_seq),
      .sch_busy       (sch_busy),
      .bank_use       (bank_use),
      .sch_events     (sch_events),
      .fe_beat_valid  (fe_beat_valid),
      .fe_beat_index  (fe_beat_index),
      .fe_beat_last   (fe_beat_last),
      .fe_done_valid  (fe_done_valid),
      .fe_done_status (fe_done_status),
      .fe_done_backup (fe_done_backup),
      .fe_done_ta     (fe_done_ta),
      .fe_lead        (fe_lead),
      .fe_wr_en       (fe_wr_en),
      .fe_wr_slot     (fe_wr_slot),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job_slot       (job_slot),
      .job_seq        (job_seq),
      .job_first      (job_first),
      .job_bind       (job_bind),
      .slot_words     (slot_words),
      .res_active     (res_active),
      .res_slot       (res_slot),
      .res_cycles     (res_cycles),
      .det_cancel     (det_cancel),
      .det_cancel_slot(det_cancel_slot),
      .det_cancel_done(det_cancel_done),
      .job_done_valid (job_done_valid),
      .job_done_slot  (job_done_slot),
      .dec_start_valid(dec_start_valid),
      .dec_start_ready(dec_start_ready),
      .dec_slot       (dec_slot),
      .dec_store      (dec_store),
      .dec_bind       (dec_bind),
      .dec_stop       (dec_stop),
      .dec_done_valid (dec_done_valid),
      .dec_done_conv  (dec_done_conv),
      .dec_done_iters (dec_done_iters),
      .dec_done_unsat (dec_done_unsat),
      .dec_iter_cycles(dec_iter_cycles),
      .rel_valid      (rel_valid),
      .rel_ready      (rel_ready),
      .rel_store      (rel_store),
      .rel_zero       (rel_zero),
      .rel_bind       (rel_bind),
      .rel_status     (rel_status),
      .rel_done       (rel_done),
      .rel_outcome    (m_axis_tuser[`WP_TU_OUT_LSB+:`WP_OUT_W]),
      .met_sec_valid  (met_sec_valid),
      .met_sec_glob   (met_sec_glob),
      .met_sec_loc    (met_sec_loc),
      .met_sec_fail   (met_sec_fail),
      .met_sec_cut    (met_sec_cut),
      .met_sec_overrun(met_sec_overrun),
      .met_sec_unsat  (met_sec_unsat)
  );

  wp_sbuf u_sbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush     (dp_flush),
      .fe_beat_valid(fe_beat_valid),
      .fe_beat_data (fe_beat_data),
      .fe_beat_erase(fe_beat_erase),
      .fe_beat_index(fe_beat_index),
      .fe_beat_last (fe_beat_last),
      .fe_wr_en     (fe_wr_en),
      .fe_wr_slot   (fe_wr_slot),
      .drd_valid    (drd_valid),
      .drd_ready    (drd_ready),
      .drd_slot     (drd_slot),
      .drd_word     (drd_word),
      .drd_rsp_valid(drd_rsp_valid),
      .drd_rsp_data (drd_rsp_data),
      .dwr_valid    (dwr_valid),
      .dwr_ready    (dwr_ready),
      .dwr_slot     (dwr_slot),
      .dwr_word     (dwr_word),
      .dwr_data     (dwr_data),
      .dld_valid    (dld_valid),
      .dld_ready    (dld_ready),
      .dld_slot     (dld_slot),
      .dld_block    (dld_block),
      .dld_rsp_valid(dld_rsp_valid),
      .dld_rsp_data (dld_rsp_data),
      .dext_valid   (dext_valid),
      .dext_ready   (dext_ready),
      .dext_slot    (dext_slot),
      .dext_block   (dext_block),
      .dext_data    (dext_data),
      .ddec_valid   (ddec_valid),
      .ddec_ready   (ddec_ready),
      .ddec_store   (ddec_store),
      .ddec_block   (ddec_block),
      .ddec_data    (ddec_data),
      .rrd_valid    (rrd_valid),
      .rrd_ready    (rrd_ready),
      .rrd_store    (rrd_store),
      .rrd_addr     (rrd_addr),
      .rrd_rsp_valid(rrd_rsp_valid),
      .rrd_rsp_data (rrd_rsp_data)
  );

  wp_det u_det (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_flush       (dp_flush),
      .tbl_wr_valid   (tbl_wr_valid),
      .tbl_wr_sel     (tbl_wr_sel),
      .tbl_wr_bank    (tbl_wr_bank),
      .tbl_wr_addr    (tbl_wr_addr),
      .tbl_wr_data    (tbl_wr_data),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job_slot       (job_slot),
      .job_seq        (job_seq),
      .job_first      (job_first),
      .job_bind       (job_bind),
      .slot_words     (slot_words),
      .res_active     (res_active),
      .res_slot       (res_slot),
      .res_cycles     (res_cycles),
      .det_cancel     (det_cancel),
      .det_cancel_slot(det_cancel_slot),
      .det_cancel_done(det_cancel_done),
      .job_done_valid (job_done_valid),
      .job_done_slot  (job_done_slot),
      .det_lowrel_inc (det_lowrel_inc),
      .drd_valid      (drd_valid),
      .drd_ready      (drd_ready),
      .drd_slot       (drd_slot),
      .drd_word       (drd_word),
      .drd_rsp_valid  (drd_rsp_valid),
      .drd_rsp_data   (drd_rsp_data),
      .dwr_valid      (dwr_valid),
      .dwr_ready      (dwr_ready),
      .dwr_slot       (dwr_slot),
      .dwr_word       (dwr_word),
      .dwr_data       (dwr_data)
  );

  wp_ldpc_dec u_ldpc_dec (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_flush       (dp_flush),
      .tbl_wr_valid   (tbl_wr_valid),
      .tbl_wr_sel     (tbl_wr_sel),
      .tbl_wr_bank    (tbl_wr_bank),
      .tbl_wr_addr    (tbl_wr_addr),
      .tbl_wr_data    (tbl_wr_data),
      .dec_start_valid(dec_start_valid),
      .dec_start_ready(dec_start_ready),
      .dec_slot       (dec_slot),
      .dec_store      (dec_store),
      .dec_bind       (dec_bind),
      .dec_stop       (dec_stop),
      .dec_done_valid (dec_done_valid),
      .dec_done_conv  (dec_done_conv),
      .dec_done_iters (dec_done_iters),
      .dec_done_unsat (dec_done_unsat),
      .dec_done_stalls(dec_done_stalls),
      .dec_iter_cycles(dec_iter_cycles),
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
      .ddec_data      (ddec_data)
  );

  wp_release u_release (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush     (dp_flush),
      .tbl_wr_valid (tbl_wr_valid),
      .tbl_wr_sel   (tbl_wr_sel),
      .tbl_wr_bank  (tbl_wr_bank),
      .tbl_wr_addr  (tbl_wr_addr),
      .tbl_wr_data  (tbl_wr_data),
      .tbl_open     (tbl_open),
      .tbl_open_sel (tbl_open_sel),
      .tbl_open_bank(tbl_open_bank),
      .tbl_dup_err  (tbl_dup_err),
      .rel_valid    (rel_valid),
      .rel_ready    (rel_ready),
      .rel_store    (rel_store),
      .rel_zero     (rel_zero),
      .rel_bind     (rel_bind),
      .rel_status   (rel_status),
      .rel_done     (rel_done),
      .rrd_valid    (rrd_valid),
      .rrd_ready    (rrd_ready),
      .rrd_store    (rrd_store),
      .rrd_addr     (rrd_addr),
      .rrd_rsp_valid(rrd_rsp_valid),
      .rrd_rsp_data (rrd_rsp_data),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready)
  );

  // Write path
  wire                     enc_start;
  wire [     `WP_NB_W-1:0] enc_nb;
  wire [     `WP_MB_W-1:0] enc_mb;
  wire                     enc_ebank;
  wire                     enc_abort;
  wire                     enc_busy;
  wire                     enc_done;
  wire                     enc_buf_en;
  wire                     enc_buf_we;
  wire [    `WP_BLK_W-1:0] enc_buf_addr;
  wire [        `WP_Z-1:0] enc_buf_wdata;
  wire [        `WP_Z-1:0] enc_buf_rdata;
  wire                     out_start;
  wire [  `WP_WBIND_W-1:0] out_bind;
  wire [`WP_WSEQ_W-1:0]   out_seq;
  wire                     out_busy;
  wire                     out_release;
  wire                     out_rd_en;
  wire [    `WP_BLK_W-1:0] out_rd_addr;
  wire [        `WP_Z-1:0] out_rd_data;
  wire [`WP_WSEQS-1:0]    write_killed;
  wire [`WP_WSEQ_W-1:0]   write_next_seq;
  wire                     drain_valid;
  wire [`WP_WSEQ_W-1:0]   drain_seq;
  wire [`WP_WSEQ_W-1:0]   phy_seq;
  wire [             15:0] wdone;
  wire                     fault_short;
  wire                     fault_long;
  wire                     fault_early;
  wire                     fault_underrun;
  wire                     fault_drop;
  wire                     fault_edge;

  // Write faults by WFAULT bit
  assign wr_fault_set = {fault_edge, fault_long, fault_short, fault_drop, fault_underrun, fault_early};

  // Banks in use by read and write sectors
  assign ctrl_bank_use = bank_use | write_bank_use;

  wp_wenc u_wenc (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .write_bind    (write_bind),
      .tbl_wr_valid  (tbl_wr_valid),
      .tbl_wr_sel    (tbl_wr_sel),
      .tbl_wr_bank   (tbl_wr_bank),
      .tbl_wr_addr   (tbl_wr_addr),
      .tbl_wr_data   (tbl_wr_data),
      .dp_flush      (dp_flush),
      .enc_start     (enc_start),
      .enc_nb        (enc_nb),
      .enc_mb        (enc_mb),
      .enc_ebank     (enc_ebank),
      .enc_abort     (enc_abort),
      .enc_busy      (enc_busy),
      .enc_done      (enc_done),
      .enc_buf_en    (enc_buf_en),
      .enc_buf_we    (enc_buf_we),
      .enc_buf_addr  (enc_buf_addr),
      .enc_buf_wdata (enc_buf_wdata),
      .enc_buf_rdata (enc_buf_rdata),
      .out_start     (out_start),
      .out_bind      (out_bind),
      .out_seq       (out_seq),
      .out_busy      (out_busy),
      .out_release   (out_release),
      .out_rd_en     (out_rd_en),
      .out_rd_addr   (out_rd_addr),
      .out_rd_data   (out_rd_data),
      .killed        (write_killed),
      .next_seq      (write_next_seq),
      .drain_valid   (drain_valid),
      .drain_seq     (drain_seq),
      .phy_seq       (phy_seq),
      .wdone         (wdone),
      .wr_status     (wr_status),
      .write_bank_use(write_bank_use),
      .fault_short   (fault_short),
      .fault_long    (fault_long)
  );

  wp_ldpc_enc u_ldpc_enc (
      .clk           (clk),
      .rst_n         (rst_n),
      .tbl_wr_valid  (tbl_wr_valid),
      .tbl_wr_sel    (tbl_wr_sel),
      .tbl_wr_bank   (tbl_wr_bank),
      .tbl_wr_addr   (tbl_wr_addr),
      .tbl_wr_data   (tbl_wr_data),
      .enc_start     (enc_start),
      .enc_nb        (enc_nb),
      .enc_mb        (enc_mb),
      .enc_ebank     (enc_ebank),
      .enc_abort     (enc_abort),
      .enc_busy      (enc_busy),
      .enc_done      (enc_done),
      .enc_list_short(fault_edge),
      .buf_en        (enc_buf_en),
      .buf_we        (enc_buf_we),
      .buf_addr      (enc_buf_addr),
      .buf_wdata     (enc_buf_wdata),
      .buf_rdata     (enc_buf_rdata)
  );

  wp_wout u_wout (
      .clk           (clk),
      .rst_n         (rst_n),
      .wgate         (wgate),
      .wphy_pull     (wphy_pull),
      .wphy_valid    (wphy_valid),
      .wphy_nrz      (wphy_nrz),
      .wphy_precomp  (wphy_precomp),
      .out_start     (out_start),
      .out_bind      (out_bind),
      .out_seq       (out_seq),
      .out_busy      (out_busy),
      .out_release   (out_release),
      .out_rd_en     (out_rd_en),
      .out_rd_addr   (out_rd_addr),
      .out_rd_data   (out_rd_data),
      .killed        (write_killed),
      .next_seq      (write_next_seq),
      .dp_flush      (dp_flush),
      .drain_valid   (drain_valid),
      .drain_seq     (drain_seq),
      .phy_seq       (phy_seq),
      .wdone         (wdone),
      .fault_early   (fault_early),
      .fault_underrun(fault_underrun),
      .fault_drop    (fault_drop)
  );

endmodule
