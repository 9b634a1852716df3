// Reset from unknown state

`timescale 1ns / 1ps

module klt_gate_reset_tb;

  localparam real CLOCK_PERIOD = 3.0;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic s_axis_tready;
  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic fault_p;
  logic fault_n;

  logic [10:0] control;
  int unsigned errors = 0;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  // Inputs idle and known, every register of the block unknown
  klt_isp dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(1'b0),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (32'd0),
      .s_axis_tkeep (4'd0),
      .s_axis_tuser (1'b0),
      .s_axis_tlast (1'b0),
      .s_axis_tdest (2'd0),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b0),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b0),
      .m_axi_bid    (4'd0),
      .m_axi_bresp  (2'd0),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b0),
      .m_axi_rid    (4'd0),
      .m_axi_rdata  (128'd0),
      .m_axi_rresp  (2'd0),
      .m_axi_rlast  (1'b0),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        (16'd0),
      .pwdata       (32'd0),
      .pstrb        (4'd0),
      .pprot        (3'd0),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
      .fault_p      (fault_p),
      .fault_n      (fault_n)
  );

  assign control = {
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_axis_tready,
    pready,
    pslverr,
    irq,
    fault_p,
    fault_n
  };

  initial begin
    // Hold reset, then release it between edges
    repeat (RESET_CYCLES) @(posedge clk);
    $display("reset: control outputs %b after %0d cycles in reset", control, RESET_CYCLES);
    @(negedge clk);
    rst_n = 1'b1;

    // Check the control outputs in the cycles after release
    repeat (CHECK_CYCLES) begin
      @(posedge clk);
      #(CLOCK_PERIOD / 4);
      if ($isunknown(control)) begin
        $display("ERROR: unknown control output after reset: awvalid %b wvalid %b bready %b",
                 m_axi_awvalid, m_axi_wvalid, m_axi_bready);
        $display("ERROR:   arvalid %b rready %b", m_axi_arvalid, m_axi_rready);
        $display("ERROR:   tready %b pready %b pslverr %b irq %b fault_p %b fault_n %b",
                 s_axis_tready, pready, pslverr, irq, fault_p, fault_n);
        errors++;
      end
    end
    $display("reset: control outputs %b, %0d cycles checked after release", control, CHECK_CYCLES);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d cycles with an unknown control output", errors);
    $finish;
  end

endmodule
