// Statistics unit

module klt_stats
  import klt_pkg::*;
(
    input  logic              clk,
    input  logic              rst,
    input  geom_cfg_t         geom,
    input  stats_cfg_t        cfg,
           klt_frame_if.unit  frame,
           klt_pix_if.mon     in,
           klt_stats_if.stats rd,
    input  inj_req_t          inj,
    output logic              inj_done,
           klt_fault_if.src   fault
);

  // Placeholder until the unit is built
  assign frame.idle = 1'b1;
  assign rd.bank_valid = 1'b0;
  assign rd.bank = 1'b0;
  assign rd.rd_data = '0;
  assign rd.rd_error = 1'b0;
  assign fault.corrected = '0;
  assign fault.fault = '0;
  assign inj_done = 1'b0;

endmodule
