// Pixel-pair stream between units

interface klt_pix_if #(
    parameter int unsigned LANE_W = 14
);
  logic                   valid;
  logic                   ready;
  logic                   sof;
  logic                   eol;
  logic [1:0][LANE_W-1:0] data;

  modport src(output valid, output sof, output eol, output data, input ready);
  modport snk(input valid, input sof, input eol, input data, output ready);
  modport mon(input valid, input ready, input sof, input eol, input data);
endinterface
