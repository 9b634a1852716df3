// DMA burst issue and responses

module klt_dma_issue
  import klt_pkg::*;
#(
    parameter int unsigned REQUESTERS = 4,
    parameter int unsigned SOURCE_W   = 2
) (
    input  logic                                                              clk,
    input  logic                                                              rst,
    input  logic     [                   REQUESTERS-1:0]                      request,
    input  logic     [                   REQUESTERS-1:0]                      discard,
    input  logic     [                   REQUESTERS-1:0][DMA_WORD_ADDR_W-1:0] request_addr,
    input  logic     [                   REQUESTERS-1:0][                3:0] request_len,
    input  logic     [                   REQUESTERS-1:0]                      request_slot,
    input  logic                                                              order_full,
    output logic     [                   REQUESTERS-1:0]                      grant,
    output logic                                                              issue,
    output logic                                                              issue_discard,
    output logic     [                     SOURCE_W-1:0]                      issue_source,
    output logic                                                              issue_slot,
    output logic     [                              3:0]                      issue_len,
    output logic     [                   AXI_ADDR_W-1:0]                      m_axi_awaddr,
    output logic     [                              7:0]                      m_axi_awlen,
    output logic                                                              m_axi_awvalid,
    input  logic                                                              m_axi_awready,
    input  logic                                                              m_axi_wvalid,
    input  logic                                                              m_axi_wready,
    input  logic                                                              m_axi_wlast,
    input  logic     [                              1:0]                      m_axi_bresp,
    input  logic                                                              m_axi_bvalid,
    output logic                                                              m_axi_bready,
    input  logic     [                             15:0]                      resp_limit,
    input  logic     [                     SOURCE_W-1:0]                      ledger_source,
    input  logic                                                              ledger_slot,
    output logic                                                              response,
    output logic                                                              response_error,
    output logic     [                     SOURCE_W-1:0]                      response_source,
    output logic                                                              response_slot,
    output logic                                                              timeout,
    output logic                                                              timeout_slot,
    output logic     [$clog2(DMA_MAX_OUTSTANDING+1)-1:0]                      outstanding,
    output logic                                                              corrected,
    output logic                                                              uncorrectable,
    input  inj_req_t                                                          inj,
    output logic                                                              inj_done
);

  localparam int unsigned OUTSTANDING_W = $clog2(DMA_MAX_OUTSTANDING + 1);
  localparam int unsigned B_ORDER_W = SOURCE_W + 1;
  localparam int unsigned B_ORDER_CODE_W = B_ORDER_W + RAM_CHECK_W;
  localparam int unsigned WAIT_W = 17;

  // Round robin, starting after the last grant
  logic [REQUESTERS-1:0] eligible;
  logic [  SOURCE_W-1:0] last_grant;
  logic                  aw_free;
  logic                  issue_room;

  assign issue_room = aw_free && (outstanding < OUTSTANDING_W'(DMA_MAX_OUTSTANDING)) && !order_full;

  always_comb begin
    for (int source = 0; source < REQUESTERS; source++) begin
      eligible[source] = request[source] && !order_full && (discard[source] || issue_room);
    end
  end

  always_comb begin
    grant = '0;
    for (int step = 1; step <= REQUESTERS; step++) begin
      int candidate;
      candidate = int'(last_grant) + step;
      if (candidate >= REQUESTERS) begin
        candidate = candidate - REQUESTERS;
      end
      for (int source = 0; source < REQUESTERS; source++) begin
        if ((candidate == source) && eligible[source] && (grant == '0)) begin
          grant[source] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      last_grant <= SOURCE_W'(REQUESTERS - 1);
    end else begin
      for (int source = 0; source < REQUESTERS; source++) begin
        if (grant[source]) begin
          last_grant <= SOURCE_W'(source);
        end
      end
    end
  end

  // Form the granted burst
  logic [AXI_ADDR_W-1:0] issue_addr;

  always_comb begin
    issue         = |grant;
    issue_discard = 1'b0;
    issue_source  = '0;
    issue_slot    = 1'b0;
    issue_len     = '0;
    issue_addr    = '0;
    for (int source = 0; source < REQUESTERS; source++) begin
      if (grant[source]) begin
        issue_discard = discard[source];
        issue_source  = SOURCE_W'(source);
        issue_slot    = request_slot[source];
        issue_len     = request_len[source];
        issue_addr    = {request_addr[source], 4'b0};
      end
    end
  end

  // Address channel through a register slice
  // Grant a burst only while the slice has room, which keeps AWREADY out of the
  // arbiter and the burst queues. Bursts held in the slice already count as outstanding.
  logic sent;

  assign sent = issue && !issue_discard;

  klt_skid #(
      .WIDTH(AXI_ADDR_W + 8)
  ) u_aw_slice (
      .clk      (clk),
      .rst      (rst),
      .in_valid (sent),
      .in_ready (aw_free),
      .in_data  ({issue_addr, 8'(issue_len)}),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data ({m_axi_awaddr, m_axi_awlen})
  );

  // Match responses with bursts in issue order
  logic                                     b_order_empty;
  logic                                     b_order_full;
  logic [                    B_ORDER_W-1:0] b_order_rdata;
  logic [$clog2(DMA_MAX_OUTSTANDING+1)-1:0] b_order_count;
  logic [               B_ORDER_CODE_W-1:0] b_order_inject;
  logic                                     b_order_broken;

  klt_inj_mask #(
      .CODE_W(B_ORDER_CODE_W),
      .TARGET(INJ_DMA_B_ORDER)
  ) u_inj (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(sent),
      .mask (b_order_inject),
      .done (inj_done)
  );

  klt_fifo #(
      .DEPTH(DMA_MAX_OUTSTANDING),
      .WIDTH(B_ORDER_W),
      .ECC  (1'b1)
  ) u_b_order (
      .clk          (clk),
      .rst          (rst),
      .clear        (1'b0),
      .push         (sent),
      .wdata        ({issue_source, issue_slot}),
      .inject       (b_order_inject),
      .full         (b_order_full),
      .pop          (response),
      .rdata        (b_order_rdata),
      .empty        (b_order_empty),
      .count        (b_order_count),
      .corrected    (corrected),
      .uncorrectable(b_order_broken)
  );

  assign m_axi_bready = !rst;
  assign response = m_axi_bvalid && m_axi_bready && !b_order_empty;
  assign response_error = m_axi_bresp[1];

  // Name the burst of a failed head entry from the ledger. The failure is
  // reported when the entry is used, at its response, so the entry of a
  // record burst never reaches that record's beats.
  logic head_broken;
  logic broken_held;

  assign head_broken = (b_order_broken || broken_held) && !b_order_empty;

  always_ff @(posedge clk) begin
    if (rst) begin
      broken_held   <= 1'b0;
      uncorrectable <= 1'b0;
    end else begin
      broken_held   <= head_broken && !response;
      uncorrectable <= head_broken && response;
    end
  end

  assign {response_source, response_slot} = head_broken ? {ledger_source, ledger_slot}
      : b_order_rdata;

  // Count bursts in flight
  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(sent) - OUTSTANDING_W'(response);
    end
  end

  // Time the oldest response
  logic [OUTSTANDING_W-1:0] awaiting;
  logic [       WAIT_W-1:0] wait_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      awaiting   <= '0;
      wait_count <= '0;
    end else begin
      awaiting <= awaiting + OUTSTANDING_W'(m_axi_wvalid && m_axi_wready && m_axi_wlast)
          - OUTSTANDING_W'(response);
      if (response || (awaiting == '0)) begin
        wait_count <= '0;
      end else if (wait_count != '1) begin
        wait_count <= wait_count + 1'b1;
      end
    end
  end

  assign timeout = (awaiting != '0) && !response && (wait_count == WAIT_W'(resp_limit))
      && !b_order_empty;
  assign timeout_slot = response_slot;

  logic unused_bits;
  assign unused_bits = ^{m_axi_bresp[0], b_order_full, b_order_count};

endmodule
