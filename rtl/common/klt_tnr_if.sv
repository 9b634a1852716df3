// Reference control between the sequencer, the DMA and the noise filter

interface klt_tnr_if;
  import klt_pkg::*;

  // Frame start and the reference it may use, from the sequencer
  logic                  start;
  logic                  use_ref;
  logic [AXI_ADDR_W-1:0] y_base;
  logic [AXI_ADDR_W-1:0] uv_base;

  // Reference frame as the DMA wrote it
  logic [          31:0] crc_y;
  logic [          31:0] crc_uv;
  logic [  HEIGHT_W-1:0] y_rows_ok;
  logic [  HEIGHT_W-1:0] uv_rows_ok;

  // Reference outcome of the current frame
  logic                  ref_done;
  logic                  ref_fail;
  logic                  read_error;

  modport seq(
      output start,
      output use_ref,
      output y_base,
      output uv_base,
      input ref_done,
      input ref_fail,
      input read_error
  );
  modport dma(output crc_y, output crc_uv, output y_rows_ok, output uv_rows_ok);
  modport unit(
      input start,
      input use_ref,
      input y_base,
      input uv_base,
      input crc_y,
      input crc_uv,
      input y_rows_ok,
      input uv_rows_ok,
      output ref_done,
      output ref_fail,
      output read_error
  );
  // Unit testbenches drive both control sides
  modport ctrl(
      output start,
      output use_ref,
      output y_base,
      output uv_base,
      output crc_y,
      output crc_uv,
      output y_rows_ok,
      output uv_rows_ok,
      input ref_done,
      input ref_fail,
      input read_error
  );
endinterface
