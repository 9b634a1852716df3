// Safety unit at the size the top builds

module klt_safety_pnr
  import klt_pkg::*;
#(
    localparam int unsigned PIPE_UNITS  = 8,
    localparam int unsigned FAULT_UNITS = 10
) (
    input  logic                                            clk,
    input  logic                                            rst,
           klt_seq_if.ctrl                                  seq,
           klt_desc_if.ctrl                                 desc,
           klt_ctl_if.safety                                ctl,
           klt_lines_if.mon                                 lines,
    output logic                                            flush,
    output logic                                            frame_done,
    input  logic             [ PIPE_UNITS-1:0]              unit_idle,
    input  logic             [FAULT_UNITS-1:0][FAULT_W-1:0] unit_fault,
    input  logic             [FAULT_UNITS-1:0][ CORR_W-1:0] unit_corrected,
    output logic                                            fault_p,
    output logic                                            fault_n,
    output logic                                            irq
);

  klt_safety #(
      .PIPE_UNITS (PIPE_UNITS),
      .FAULT_UNITS(FAULT_UNITS)
  ) u_safety (
      .clk           (clk),
      .rst           (rst),
      .seq           (seq),
      .desc          (desc),
      .ctl           (ctl),
      .lines         (lines),
      .flush         (flush),
      .frame_done    (frame_done),
      .unit_idle     (unit_idle),
      .unit_fault    (unit_fault),
      .unit_corrected(unit_corrected),
      .fault_p       (fault_p),
      .fault_n       (fault_n),
      .irq           (irq)
  );

endmodule
