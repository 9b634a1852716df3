// Safety unit at the size the top builds

module klt_safety_pnr
  import klt_pkg::*;
#(
    localparam int unsigned PIPE_UNITS  = 10,
    localparam int unsigned FAULT_UNITS = 12
) (
    input  logic                                            clk,
    input  logic                                            rst,
    input  logic                                            test_pair,
    input  geom_cfg_t                                       geom,
    input  dma_cfg_t                                        dma_cfg,
    input  logic                                            tnr_enable,
           klt_seq_if.ctrl                                  seq,
           klt_desc_if.ctrl                                 desc,
           klt_ctl_if.safety                                ctl,
           klt_lines_if.mon                                 lines,
           klt_tone_if.seq                                  tone,
           klt_tnr_if.seq                                   tnr,
    output logic                                            flush,
    output logic                                            frame_done,
    input  logic             [ PIPE_UNITS-1:0]              unit_idle,
    input  logic             [FAULT_UNITS-1:0][FAULT_W-1:0] unit_fault,
    input  logic             [FAULT_UNITS-1:0][ CORR_W-1:0] unit_corrected,
    input  logic                                            input_line_end,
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
      .geom          (geom),
      .dma_cfg       (dma_cfg),
      .tnr_enable    (tnr_enable),
      .seq           (seq),
      .desc          (desc),
      .ctl           (ctl),
      .lines         (lines),
      .tone          (tone),
      .tnr           (tnr),
      .flush         (flush),
      .frame_done    (frame_done),
      .unit_idle     (unit_idle),
      .unit_fault    (unit_fault),
      .unit_corrected(unit_corrected),
      .input_line_end(input_line_end),
      .fault_p       (fault_p),
      .fault_n       (fault_n),
      .irq           (irq)
  );

endmodule
