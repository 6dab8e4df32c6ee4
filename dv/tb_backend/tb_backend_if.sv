// Back-end bench pin interface
`include "wp_defs.vh"

interface tb_backend_if (
    input logic clk
);
  logic                       rst_n;
  longint                     cycle;

  logic   [`WP_ADC_BUS_W-1:0] adc_data;
  logic                       rgate;
  logic                       wgate;

  logic   [             63:0] m_axis_tdata;
  logic                       m_axis_tlast;
  logic   [  `WP_TUSER_W-1:0] m_axis_tuser;
  logic                       m_axis_tvalid;
  logic                       m_axis_tready;

  logic                       s_axis_tready;
  logic                       wphy_valid;
  logic   [              3:0] wphy_nrz;
  logic   [             11:0] wphy_precomp;

  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic   [             15:0] paddr;
  logic   [             31:0] pwdata;
  logic   [              3:0] pstrb;
  logic   [             31:0] prdata;
  logic                       pready;
  logic                       pslverr;

  logic                       irq;
endinterface
