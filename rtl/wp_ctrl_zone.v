// Zone register sets
`include "wp_defs.vh"

module wp_ctrl_zone #(
    parameter integer ZONE_WORDS = 28,
    parameter integer WORD_W = 5
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   rgate,
    input  wire                   wgate,
    input  wire                   shadow_we,
    input  wire                   retry_we,
    input  wire [     WORD_W-1:0] wr_word,
    input  wire [           31:0] wr_data,
    input  wire                   commit,
    input  wire [     WORD_W-1:0] rd_word,
    output wire [           31:0] shadow_rdata,
    output wire [           31:0] active_rdata,
    output wire [           31:0] retry_rdata,
    output wire                   armed,
    output wire [            5:0] shadow_uses,
    output wire [            5:0] active_uses,
    output wire [            5:0] armed_uses,
    output wire [`WP_FECFG_W-1:0] fe_cfg,
    output wire [ `WP_BIND_W-1:0] zone_bind,
    output wire [ `WP_TUNE_W-1:0] retry_tune,
    output wire [`WP_WBIND_W-1:0] write_bind
);

  localparam integer IMAGE_W = 32 * ZONE_WORDS;

  // Register words within a set
  localparam integer W_FORMAT = 0;
  localparam integer W_BCODE = 1;
  localparam integer W_CODED = 2;
  localparam integer W_TARGET = 3;
  localparam integer W_DDNP = 4;
  localparam integer W_DET = 12;
  localparam integer W_ADAPT = 13;
  localparam integer W_COND = 16;
  localparam integer W_TIMING = 17;
  localparam integer W_GAIN = 18;
  localparam integer W_EQTAP = 19;
  localparam integer W_SYNC = 24;
  localparam integer W_FRAME = 25;
  localparam integer W_LEAD = 26;
  localparam integer W_START = 27;

  // Write-path zone words
  localparam integer W_PCOMP0 = 22;
  localparam integer W_PCOMP1 = 23;

  localparam integer DDNP_SETS = 8;

  // Gate edges
  reg  rgate_reg;
  reg  wgate_reg;
  wire rgate_edge = rgate && !rgate_reg;
  wire gate_edge = rgate_edge || (wgate && !wgate_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      rgate_reg <= 1'b0;
      wgate_reg <= 1'b0;
    end else begin
      rgate_reg <= rgate;
      wgate_reg <= wgate;
    end
  end

  // Shadow and retry sets
  reg [IMAGE_W-1:0] shadow_reg;
  reg [IMAGE_W-1:0] retry_reg;

  integer word;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_reg <= {IMAGE_W{1'b0}};
      retry_reg  <= {IMAGE_W{1'b0}};
    end else begin
      for (word = 0; word < ZONE_WORDS; word = word + 1) begin
        if (shadow_we && wr_word == word[WORD_W-1:0]) begin
          shadow_reg[32*word+:32] <= wr_data & word_mask(word);
        end
        if (retry_we && wr_word == word[WORD_W-1:0]) begin
          retry_reg[32*word+:32] <= wr_data & retry_mask(word);
        end
      end
    end
  end

  // Armed and active sets
  reg [IMAGE_W-1:0] armed_reg;
  reg [IMAGE_W-1:0] active_reg;
  reg               armed_valid_reg;
  reg               active_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg        <= {IMAGE_W{1'b0}};
      active_reg       <= {IMAGE_W{1'b0}};
      armed_valid_reg  <= 1'b0;
      active_valid_reg <= 1'b0;
    end else begin
      if (gate_edge && armed_valid_reg) begin
        active_reg       <= armed_reg;
        active_valid_reg <= 1'b1;
      end

      // An edge in the commit cycle takes the set armed before it
      if (commit) begin
        armed_reg       <= shadow_reg;
        armed_valid_reg <= 1'b1;
      end else if (gate_edge) begin
        armed_valid_reg <= 1'b0;
      end
    end
  end

  // Front-end settings of the latest read gate
  // Load only at an rgate edge. A wgate edge can activate an armed set while
  // the read gate marker is still on its way through the front end.
  reg [`WP_FECFG_W-1:0] fe_cfg_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fe_cfg_reg <= {`WP_FECFG_W{1'b0}};
    end else if (rgate_edge) begin
      fe_cfg_reg <= armed_valid_reg ? fe_of(armed_reg) : fe_of(active_reg);
    end
  end

  // Readback
  assign shadow_rdata = shadow_reg[32*rd_word+:32];
  assign active_rdata = active_reg[32*rd_word+:32];
  assign retry_rdata  = retry_reg[32*rd_word+:32];

  // Bank use
  assign armed        = armed_valid_reg;
  assign shadow_uses  = uses_of(shadow_reg);
  assign active_uses  = active_valid_reg ? uses_of(active_reg) : 6'd0;
  assign armed_uses   = armed_valid_reg ? uses_of(armed_reg) : 6'd0;

  // Settings records
  assign fe_cfg       = fe_cfg_reg;
  assign zone_bind    = armed_valid_reg ? bind_of(armed_reg) : bind_of(active_reg);
  assign retry_tune   = tune_of(retry_reg);

  // Write binding, taken like a read binding
  assign write_bind   = armed_valid_reg ? write_of(armed_reg) : write_of(active_reg);

  // Each record takes only the implemented fields of an image
  /* verilator lint_off UNUSEDSIGNAL */

  // Implemented bits of each register word
  function automatic [31:0] word_mask;
    input integer index;
    begin
      if (index == W_FORMAT) word_mask = 32'h03FF_FFFF;
      else if (index == W_BCODE) word_mask = 32'hFFFF_1FFF;
      else if (index == W_CODED) word_mask = 32'h0000_FFFF;
      else if (index == W_TARGET) word_mask = 32'h3FFF_FFFF;
      else if (index >= W_DDNP && index < W_DDNP + DDNP_SETS) word_mask = 32'h0003_FFFF;
      else if (index == W_DET) word_mask = 32'h003F_FFFF;
      else if (index == W_ADAPT) word_mask = 32'h0000_00FF;
      else if (index == W_COND) word_mask = 32'h0FFF_FFFF;
      else if (index == W_TIMING) word_mask = 32'hFFFF_FFFF;
      else if (index == W_GAIN) word_mask = 32'h0FFF_FFFF;
      else if (index == W_EQTAP || index == W_EQTAP + 1) word_mask = 32'hFFFF_FFFF;
      else if (index == W_EQTAP + 2) word_mask = 32'h0000_FFFF;
      else if (index == W_SYNC) word_mask = 32'hFFFF_FFFF;
      else if (index == W_FRAME) word_mask = 32'h07FF_FFFF;
      else if (index == W_LEAD) word_mask = 32'h0000_FFFF;
      else if (index == W_START) word_mask = 32'h0000_000F;
      else if (index == W_PCOMP0 || index == W_PCOMP1) word_mask = 32'h00FF_FFFF;
      else word_mask = 32'h0000_0000;
    end
  endfunction

  // The retry set holds only the tuning words
  function automatic [31:0] retry_mask;
    input integer index;
    begin
      if (index >= W_DDNP && index <= W_DET) retry_mask = word_mask(index);
      else retry_mask = 32'h0000_0000;
    end
  endfunction

  // Banks a set names
  function automatic [5:0] uses_of;
    input [IMAGE_W-1:0] image;
    reg [31:0] format;
    begin
      format                      = image[32*W_FORMAT+:32];
      uses_of                     = 6'd0;
      uses_of[{2'd0, format[19]}] = 1'b1;
      uses_of[{2'd1, format[21]}] = format[20];
      uses_of[{2'd2, format[23]}] = format[22];
    end
  endfunction

  // Tuning part of the binding
  function automatic [`WP_TUNE_W-1:0] tune_of;
    input [IMAGE_W-1:0] image;
    reg [31:0] det;
    integer set;
    begin
      det     = image[32*W_DET+:32];
      tune_of = {`WP_TUNE_W{1'b0}};
      for (set = 0; set < DDNP_SETS; set = set + 1) begin
        tune_of[`WP_DDNP_SET_W*set+:`WP_DDNP_SET_W] = image[32*(W_DDNP+set)+:`WP_DDNP_SET_W];
      end
      tune_of[`WP_B_PMEM_LSB-`WP_B_TUNE_LSB+:`WP_B_PMEM_W]  = det[6:0];
      tune_of[`WP_B_SDET_LSB-`WP_B_TUNE_LSB+:`WP_B_SCALE_W] = det[10:7];
      tune_of[`WP_B_SDEC_LSB-`WP_B_TUNE_LSB+:`WP_B_SCALE_W] = det[14:11];
      tune_of[`WP_B_GBUD_LSB-`WP_B_TUNE_LSB+:`WP_B_GBUD_W]  = det[17:15];
      tune_of[`WP_B_LBUD_LSB-`WP_B_TUNE_LSB+:`WP_B_LBUD_W]  = det[21:18];
    end
  endfunction

  // Binding record
  function automatic [`WP_BIND_W-1:0] bind_of;
    input [IMAGE_W-1:0] image;
    reg [31:0] format;
    reg [31:0] bcode;
    begin
      format                                        = image[32*W_FORMAT+:32];
      bcode                                         = image[32*W_BCODE+:32];
      bind_of                                       = {`WP_BIND_W{1'b0}};
      bind_of[`WP_B_SIZE4K_BIT]                     = format[0];
      bind_of[`WP_B_NB_LSB+:`WP_NB_W]               = format[7:1];
      bind_of[`WP_B_MB_LSB+:`WP_MB_W]               = format[11:8];
      bind_of[`WP_B_PPER_LSB+:`WP_B_PPER_W]         = format[18:12];
      bind_of[`WP_B_EBANK_BIT]                      = format[19];
      bind_of[`WP_B_BC_EN_BIT]                      = format[20];
      bind_of[`WP_B_BC_BANK_BIT]                    = format[21];
      bind_of[`WP_B_BT_EN_BIT]                      = format[22];
      bind_of[`WP_B_BT_BANK_BIT]                    = format[23];
      bind_of[`WP_B_SCR_EN_BIT]                     = format[24];
      bind_of[`WP_B_PRE_EN_BIT]                     = format[25];
      bind_of[`WP_B_BC_M_LSB+:`WP_B_BC_MN_W]        = bcode[3:0];
      bind_of[`WP_B_BC_N_LSB+:`WP_B_BC_MN_W]        = bcode[7:4];
      bind_of[`WP_B_BT_LEN_LSB+:`WP_BT_POS_W]       = bcode[12:8];
      bind_of[`WP_B_SCR_SEED_LSB+:`WP_B_SCR_SEED_W] = bcode[31:16];
      bind_of[`WP_B_START_LSB+:4]                   = image[32*W_START+:4];
      bind_of[`WP_B_CODED_LSB+:`WP_B_CODED_W]       = image[32*W_CODED+:16];
      bind_of[`WP_B_TARGET_LSB+:`WP_TARGET_W]       = image[32*W_TARGET+:30];
      bind_of[`WP_B_TUNE_LSB+:`WP_TUNE_W]           = tune_of(image);
    end
  endfunction

  // Front-end settings record
  function automatic [`WP_FECFG_W-1:0] fe_of;
    input [IMAGE_W-1:0] image;
    reg [31:0] cond;
    reg [31:0] adapt;
    reg [31:0] timing;
    reg [31:0] gain;
    reg [31:0] sync;
    reg [31:0] frame;
    integer tap;
    begin
      cond                                = image[32*W_COND+:32];
      adapt                               = image[32*W_ADAPT+:32];
      timing                              = image[32*W_TIMING+:32];
      gain                                = image[32*W_GAIN+:32];
      sync                                = image[32*W_SYNC+:32];
      frame                               = image[32*W_FRAME+:32];
      fe_of                               = {`WP_FECFG_W{1'b0}};
      fe_of[`WP_F_DC_SHIFT_LSB+:4]        = cond[3:0];
      fe_of[`WP_F_MRA_LSB+:6]             = cond[9:4];
      fe_of[`WP_F_TA_THR_LSB+:6]          = cond[15:10];
      fe_of[`WP_F_TA_EXT_LSB+:8]          = cond[23:16];
      fe_of[`WP_F_STEP_LSB+:`WP_F_STEP_W] = timing[15:0];
      fe_of[`WP_F_KP_ACQ_LSB+:4]          = timing[19:16];
      fe_of[`WP_F_KI_ACQ_LSB+:4]          = timing[23:20];
      fe_of[`WP_F_KP_TRK_LSB+:4]          = timing[27:24];
      fe_of[`WP_F_KI_TRK_LSB+:4]          = timing[31:28];
      fe_of[`WP_F_ACQ_LEN_LSB+:8]         = gain[7:0];
      fe_of[`WP_F_AGC_TGT_LSB+:7]         = gain[14:8];
      fe_of[`WP_F_AGC_SHIFT_LSB+:4]       = gain[18:15];
      fe_of[`WP_F_EQ_MU_LSB+:4]           = gain[22:19];
      fe_of[`WP_F_EQ_FREEZE_BIT]          = gain[23];
      for (tap = 0; tap < `WP_EQ_TAPS; tap = tap + 1) begin
        fe_of[`WP_F_EQ_TAPS_LSB+`WP_EQ_TAP_W*tap+:`WP_EQ_TAP_W] =
            image[32*(W_EQTAP+tap/4)+`WP_EQ_TAP_W*(tap%4)+:`WP_EQ_TAP_W];
      end
      fe_of[`WP_F_TARGET_LSB+:`WP_TARGET_W] = image[32*W_TARGET+:30];
      fe_of[`WP_F_PRE_LEN_LSB+:8]           = frame[7:0];
      fe_of[`WP_F_SYNC_PRI_LSB+:`WP_SYNC_W] = sync[15:0];
      fe_of[`WP_F_SYNC_BAK_LSB+:`WP_SYNC_W] = sync[31:16];
      fe_of[`WP_F_SYNC_TOL_LSB+:3]          = frame[10:8];
      fe_of[`WP_F_SYNC_WIN_LSB+:8]          = frame[18:11];
      fe_of[`WP_F_BAK_OFF_LSB+:8]           = frame[26:19];
      fe_of[`WP_F_LEAD_LSB+:16]             = image[32*W_LEAD+:16];
      fe_of[`WP_F_NB_LSB+:`WP_NB_W]         = image[32*W_FORMAT+1+:`WP_NB_W];
      fe_of[`WP_F_BLC_SHIFT_LSB+:4]         = cond[27:24];
      fe_of[`WP_F_EQ_GEAR_LSB+:2]           = adapt[1:0];
      fe_of[`WP_F_EQ_GLEN_LSB+:6]           = adapt[7:2];
      fe_of[`WP_F_MRK_LEN_LSB+:4]           = gain[27:24];
    end
  endfunction

  // Write binding record
  function automatic [`WP_WBIND_W-1:0] write_of;
    input [IMAGE_W-1:0] image;
    reg [31:0] format;
    reg [31:0] bcode;
    reg [31:0] sync;
    reg [31:0] frame;
    begin
      format                               = image[32*W_FORMAT+:32];
      bcode                                = image[32*W_BCODE+:32];
      sync                                 = image[32*W_SYNC+:32];
      frame                                = image[32*W_FRAME+:32];
      write_of                             = {`WP_WBIND_W{1'b0}};
      write_of[`WP_W_SIZE4K_BIT]           = format[0];
      write_of[`WP_W_NB_LSB+:`WP_NB_W]     = format[7:1];
      write_of[`WP_W_MB_LSB+:`WP_MB_W]     = format[11:8];
      write_of[`WP_W_PPER_LSB+:`WP_B_PPER_W] = format[18:12];
      write_of[`WP_W_EBANK_BIT]            = format[19];
      write_of[`WP_W_BC_EN_BIT]            = format[20];
      write_of[`WP_W_BC_BANK_BIT]          = format[21];
      write_of[`WP_W_SCR_EN_BIT]           = format[24];
      write_of[`WP_W_PRE_EN_BIT]           = format[25];
      write_of[`WP_W_BC_M_LSB+:`WP_B_BC_MN_W] = bcode[3:0];
      write_of[`WP_W_BC_N_LSB+:`WP_B_BC_MN_W] = bcode[7:4];
      write_of[`WP_W_SCR_SEED_LSB+:16]     = bcode[31:16];
      write_of[`WP_W_PRE_LEN_LSB+:8]       = frame[7:0];
      write_of[`WP_W_SYNC_PRI_LSB+:16]     = sync[15:0];
      write_of[`WP_W_SYNC_BAK_LSB+:16]     = sync[31:16];
      write_of[`WP_W_BAK_OFF_LSB+:8]       = frame[26:19];
      write_of[`WP_W_PCOMP_LSB+:24]        = image[32*W_PCOMP0+:24];
      write_of[`WP_W_PCOMP_LSB+24+:24]     = image[32*W_PCOMP1+:24];
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
