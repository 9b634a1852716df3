// Table copy port between the register block and a unit's active table

interface klt_tbl_if #(
    parameter int unsigned LANES  = 8,
    parameter int unsigned ADDR_W = 9,
    parameter int unsigned DATA_W = 30
);
  logic                          valid;
  logic                          ready;
  logic                          we;
  logic [ADDR_W-1:0]             addr;
  logic [ LANES-1:0][DATA_W-1:0] wdata;
  logic                          rvalid;
  logic [ LANES-1:0][DATA_W-1:0] rdata;
  logic [ LANES-1:0]             rerror;
  logic                          table_ready;

  modport master(
      output valid,
      output we,
      output addr,
      output wdata,
      output table_ready,
      input ready,
      input rvalid,
      input rdata,
      input rerror
  );
  modport slave(
      input valid,
      input we,
      input addr,
      input wdata,
      input table_ready,
      output ready,
      output rvalid,
      output rdata,
      output rerror
  );
endinterface
