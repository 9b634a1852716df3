// Safety unit at the size the top builds

module klt_safety_pnr
  import klt_pkg::*;
#(
    localparam int unsigned PIPE_UNITS  = 9,
    localparam int unsigned FAULT_UNITS = 11
) (
    input  logic                                            clk,
    input  logic                                            rst,
    input  logic                                            test_pair,
           klt_seq_if.ctrl                                  seq,
           klt_desc_if.ctrl                                 desc,
           klt_ctl_if.safety                                ctl,
           klt_lines_if.mon                                 lines,
           klt_tone_if.seq                                  tone,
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
      .test_pair     (test_pair),
      .seq           (seq),
      .desc          (desc),
      .ctl           (ctl),
      .lines         (lines),
      .tone          (tone),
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
