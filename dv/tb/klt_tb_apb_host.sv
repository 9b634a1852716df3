// APB4 host model

`timescale 1ns / 1ps

module klt_tb_apb_host
  import klt_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  int unsigned timeout_cycles = 20000;
  int unsigned accesses = 0;
  int unsigned errors_seen = 0;
  int unsigned last_wait = 0;
  bit verbose = 0;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Drive between edges with blocking assignments; two nonblocking writes
  // to one signal in one time step are not ordered alike in every simulator
  bit busy = 0;

  always @(negedge clk) begin
    if (!busy) begin
      psel = 1'b0;
      penable = 1'b0;
    end
  end

  // Run one transfer; called right after a rising edge, returns right after
  // the edge that completes it
  task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] data,
                         input logic [3:0] strobe, output logic [31:0] rdata, output bit error);
    int unsigned waited;
    busy = 1;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'd0;
    pstrb = write ? strobe : 4'd0;
    @(posedge clk);
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > timeout_cycles)
        $fatal(1, "apb: pready stuck low for %0d cycles at %h", timeout_cycles, addr);
      if (!rst_n) $fatal(1, "apb: reset during an access at %h", addr);
    end while (pready !== 1'b1);
    rdata = prdata;
    error = (pslverr === 1'b1);
    if (pslverr !== 1'b0 && pslverr !== 1'b1)
      tb_error($sformatf("apb: pslverr unknown at %h", addr));
    if ((write || error) && prdata !== 32'd0)
      tb_error($sformatf("apb: prdata %h is not 0 on a write or error at %h", prdata, addr));
    last_wait = waited - 1;
    busy = 0;
    accesses++;
    if (error) errors_seen++;
    if (verbose)
      $display(
          "apb: %s %h data %h error %0d",
          write ? "write" : "read",
          addr,
          write ? data : rdata,
          error
      );
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    access (1'b1, addr, data, 4'hF, rdata, error);
    if (error) tb_error($sformatf("apb: write %h to %h ended in PSLVERR", data, addr));
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data);
    bit error;
    access (1'b0, addr, 32'd0, 4'h0, data, error);
    if (error) tb_error($sformatf("apb: read of %h ended in PSLVERR", addr));
    if ($isunknown(data)) tb_error($sformatf("apb: read of %h returned %h", addr, data));
  endtask

  task automatic read_check(input logic [15:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      tb_error($sformatf(
               "apb: read of %h gave %h, expected %h under mask %h", addr, data, expected, mask));
  endtask

  // Access that the block must refuse with PSLVERR
  task automatic expect_error(input bit is_write, input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strobe);
    logic [31:0] rdata;
    bit error;
    access (is_write, addr, data, strobe, rdata, error);
    if (!error)
      tb_error($sformatf(
               "apb: %s of %h at %h was accepted, PSLVERR expected",
               is_write ? "write" : "read",
               data,
               addr
               ));
  endtask

endmodule
