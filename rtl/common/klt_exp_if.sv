// Pixel-pair stream with the exposure index

interface klt_exp_if;
  import klt_pkg::*;

  logic                        valid;
  logic                        ready;
  logic                        sof;
  logic                        eol;
  logic [EXP_W-1:0]            exposure;
  logic [      1:0][RAW_W-1:0] data;

  modport src(output valid, output sof, output eol, output exposure, output data, input ready);
  modport snk(input valid, input sof, input eol, input exposure, input data, output ready);
  modport mon(input valid, input ready, input sof, input eol, input exposure, input data);
endinterface
