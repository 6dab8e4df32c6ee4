# Unit constraints at 600 MHz
set ::wp_period 1667
create_clock -name clk -period $::wp_period [get_ports clk]

# Port budget of 30 percent of the period
set io_delay 500
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $data_inputs
set_load 3.0 [all_outputs]

# Do not time the reset input before placement. Its fanout reaches every
# control flop unbuffered until the reset tree is built at placement, so any
# figure now would describe the missing tree rather than the logic.
set_input_delay $io_delay -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]

# Split the period differently where a unit output arrives late or passes an
# input through logic. The arrival is the time at which the output is valid
# at the boundary. The receiving unit takes it as its input delay, and the
# driving unit gets the rest of the period as output delay, so both sides are
# timed against the same split. The output arrival of make sta-core checks
# every output against the same figure, 500 ps where no split is given.
if {[info exists ::env(WP_TOP)]} {
  set ::wp_unit $::env(WP_TOP)
} else {
  set ::wp_unit wp_top
}
set ::wp_output_arrival [dict create]

proc wp_port_bus {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] "" name
  return $name
}

proc wp_split {arrival driver driver_ports receivers} {
  if {$::wp_unit eq $driver} {
    set ports [get_ports -quiet $driver_ports]
    if {[llength $ports] == 0} {
      error "budget split: no output of $driver matches $driver_ports"
    }
    set_output_delay [expr {$::wp_period - $arrival}] -clock clk $ports
    foreach port $ports {
      dict set ::wp_output_arrival [wp_port_bus $port] $arrival
    }
  }
  foreach {receiver receiver_ports} $receivers {
    if {$::wp_unit eq $receiver} {
      set ports [get_ports -quiet $receiver_ports]
      if {[llength $ports] == 0} {
        error "budget split: no input of $receiver matches $receiver_ports"
      }
      set_input_delay $arrival -clock clk $ports
    }
  }
}

# Flop outputs that feed a path to another output
# dp_flush comes from a flop (106 ps) and reaches outputs of wp_sched, wp_det and wp_wenc
wp_split 150 wp_ctrl dp_flush {wp_sched dp_flush wp_det dp_flush wp_wenc dp_flush}
# job_slot comes from a flop (111 ps) and reaches job_ready in wp_det
wp_split 150 wp_sched job_slot {wp_det job_slot}
# enc_busy is a state flop behind its buffer and decode (235 ps) and reaches enc_start in wp_wenc
wp_split 250 wp_ldpc_enc enc_busy {wp_wenc enc_busy}
# out_busy is a flop behind two gates (221 ps) and reaches out_start in wp_wenc
wp_split 250 wp_wout out_busy {wp_wenc out_busy}
# phy_seq and wdone come from flops (114 ps) and reach wr_status in wp_wenc
wp_split 150 wp_wout {phy_seq wdone} {wp_wenc {phy_seq wdone}}
# s_seam_valid and s_carry_valid come from flops (112 ps) and reach m_table_enable in every engine
wp_split 150 wp_det {g_engine*.u_sova.s_seam_valid g_engine*.u_sova.s_carry_valid} \
  {wp_sova {s_seam_valid s_carry_valid}}
# met_rd_data comes from a flop (106 ps) and reaches s_apb_prdata in wp_ctrl
wp_split 150 wp_metrics met_rd_data {wp_ctrl met_rd_data}
# Engine requests come from flops (193 ps at most) and pass wp_det on to wp_sbuf (11 ps)
wp_split 450 wp_sova {m_rd_valid m_rd_slot m_rd_word m_wr_valid m_wr_slot} \
  {wp_det {g_engine*.u_sova.m_rd_valid g_engine*.u_sova.m_rd_slot g_engine*.u_sova.m_rd_word
    g_engine*.u_sova.m_wr_valid g_engine*.u_sova.m_wr_slot}}
# Sector-buffer replies come from flops (298 ps at most) and pass wp_det on to the engines (11 ps)
wp_split 450 wp_sbuf {drd_ready drd_rsp_data drd_rsp_valid dwr_ready} \
  {wp_det {drd_ready drd_rsp_data drd_rsp_valid dwr_ready}}

# Late outputs and paths from inputs
# The edge-table macro read and the address decode behind it take 617 ps
wp_split 650 wp_ldpc_enc {buf_addr buf_en} {wp_wenc {enc_buf_addr enc_buf_en}}
# enc_list_short follows the edge-table read (556 ps) and enc_abort (619 ps)
wp_split 650 wp_ldpc_enc enc_list_short {wp_ctrl {wr_fault_set[5]}}
# The table enable is decoded from the engine state (585 ps) and from s_seam_valid (606 ps)
wp_split 650 wp_sova m_table_enable {wp_det g_engine*.u_sova.m_table_enable}
# The write word is selected behind the output head register (520 ps)
wp_split 550 wp_sova {m_wr_data m_wr_word} {wp_det {g_engine*.u_sova.m_wr_data g_engine*.u_sova.m_wr_word}}
# wp_det passes the engine write buses through its port buffers (550 ps plus 11 ps)
wp_split 600 wp_det {dwr_data dwr_word} {wp_sbuf {dwr_data dwr_word}}
# rel_done passes m_axis_tready, a core input at 500 ps, through 71 ps of logic
wp_split 600 wp_release rel_done {wp_sched rel_done}
# met_rd_addr passes s_apb_paddr, a core input at 500 ps, through 23 ps of logic
wp_split 550 wp_ctrl met_rd_addr {wp_metrics met_rd_addr}

# Core outputs
# These leave the core, whose output budget of 500 ps leaves them 1,167 ps
wp_split 1167 wp_release {m_axis_tdata m_axis_tlast m_axis_tuser m_axis_tvalid} {}
wp_split 1167 wp_wenc s_axis_tready {}
wp_split 1167 wp_wout {wphy_valid wphy_nrz wphy_precomp} {}
wp_split 1167 wp_ctrl {s_apb_prdata s_apb_pready s_apb_pslverr irq} {}
