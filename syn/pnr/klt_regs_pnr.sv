// Register block with flat table ports

module klt_regs_pnr
  import klt_pkg::*;
#(
    localparam int unsigned TABLE_ADDR_W = 9,
    localparam int unsigned SHD_DATA_W   = 2 * SHD_GAIN_W,
    localparam int unsigned GAM_DATA_W   = 2 * GAMMA_W,
    localparam int unsigned GAM_LANES    = 2,
    localparam int unsigned GAM_ADDR_W   = 8
) (
    input  logic                                               clk,
    input  logic                                               rst,
    input  logic                                               psel,
    input  logic                                               penable,
    input  logic                                               pwrite,
    input  logic            [  APB_ADDR_W-1:0]                 paddr,
    input  logic            [            31:0]                 pwdata,
    input  logic            [             3:0]                 pstrb,
    input  logic            [             2:0]                 pprot,
    output logic            [            31:0]                 prdata,
    output logic                                               pready,
    output logic                                               pslverr,
    output cfg_t                                               cfg_out,
    output logic                                               shd_tbl_valid,
    input  logic                                               shd_tbl_ready,
    output logic                                               shd_tbl_we,
    output logic            [TABLE_ADDR_W-1:0]                 shd_tbl_addr,
    output logic            [   SHD_BANKS-1:0][SHD_DATA_W-1:0] shd_tbl_wdata,
    output logic                                               shd_tbl_table_ready,
    input  logic                                               shd_tbl_rvalid,
    input  logic            [   SHD_BANKS-1:0][SHD_DATA_W-1:0] shd_tbl_rdata,
    input  logic            [   SHD_BANKS-1:0]                 shd_tbl_rerror,
    output logic                                               gam_tbl_valid,
    input  logic                                               gam_tbl_ready,
    output logic                                               gam_tbl_we,
    output logic            [  GAM_ADDR_W-1:0]                 gam_tbl_addr,
    output logic            [   GAM_LANES-1:0][GAM_DATA_W-1:0] gam_tbl_wdata,
    output logic                                               gam_tbl_table_ready,
    input  logic                                               gam_tbl_rvalid,
    input  logic            [   GAM_LANES-1:0][GAM_DATA_W-1:0] gam_tbl_rdata,
    input  logic            [   GAM_LANES-1:0]                 gam_tbl_rerror,
           klt_ctl_if.regs                                     ctl,
           klt_fault_if.src                                    fault,
    output inj_req_t                                           inj,
    input  logic                                               inj_done
);

  klt_tbl_if #(
      .LANES (SHD_BANKS),
      .ADDR_W(TABLE_ADDR_W),
      .DATA_W(SHD_DATA_W)
  ) shd_tbl ();
  klt_tbl_if #(
      .LANES (GAM_LANES),
      .ADDR_W(GAM_ADDR_W),
      .DATA_W(GAM_DATA_W)
  ) gam_tbl ();

  assign shd_tbl_valid = shd_tbl.valid;
  assign shd_tbl_we = shd_tbl.we;
  assign shd_tbl_addr = shd_tbl.addr;
  assign shd_tbl_wdata = shd_tbl.wdata;
  assign shd_tbl_table_ready = shd_tbl.table_ready;
  assign shd_tbl.ready = shd_tbl_ready;
  assign shd_tbl.rvalid = shd_tbl_rvalid;
  assign shd_tbl.rdata = shd_tbl_rdata;
  assign shd_tbl.rerror = shd_tbl_rerror;

  assign gam_tbl_valid = gam_tbl.valid;
  assign gam_tbl_we = gam_tbl.we;
  assign gam_tbl_addr = gam_tbl.addr;
  assign gam_tbl_wdata = gam_tbl.wdata;
  assign gam_tbl_table_ready = gam_tbl.table_ready;
  assign gam_tbl.ready = gam_tbl_ready;
  assign gam_tbl.rvalid = gam_tbl_rvalid;
  assign gam_tbl.rdata = gam_tbl_rdata;
  assign gam_tbl.rerror = gam_tbl_rerror;

  klt_regs u_regs (
      .clk     (clk),
      .rst     (rst),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .cfg_out (cfg_out),
      .shd_tbl (shd_tbl),
      .gam_tbl (gam_tbl),
      .ctl     (ctl),
      .fault   (fault),
      .inj     (inj),
      .inj_done(inj_done)
  );

endmodule
