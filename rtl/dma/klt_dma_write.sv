// DMA write data engine

module klt_dma_write
  import klt_pkg::*;
#(
    parameter int unsigned SOURCES     = 3,
    parameter int unsigned SOURCE_W    = 2,
    parameter int unsigned ORDER_DEPTH = 32
) (
    input  logic                                      clk,
    input  logic                                      rst,
    input  logic                                      order_push,
    input  logic                                      order_discard,
    input  logic     [  SOURCE_W-1:0]                 order_source,
    input  logic                                      order_slot,
    input  logic     [           3:0]                 order_len,
    output logic                                      order_full,
    output logic                                      order_empty,
    output logic                                      order_pop,
    input  logic                                      ledger_sent,
    input  logic     [  SOURCE_W-1:0]                 ledger_source,
    input  logic     [           3:0]                 ledger_len,
    input  logic                                      ledger_slot,
    output logic                                      ledger_take,
    input  logic     [   SOURCES-1:0]                 purge,
    input  logic     [   SOURCES-1:0][AXI_DATA_W-1:0] data_rdata,
    input  logic     [   SOURCES-1:0]                 data_empty,
    output logic     [   SOURCES-1:0]                 data_pop,
    output logic                                      record_slot,
    output logic                                      record_phase,
    input  logic     [AXI_DATA_W-1:0]                 record_beat,
    output logic                                      burst_active,
    output logic     [  SOURCE_W-1:0]                 burst_source,
    output logic                                      burst_start,
    output logic     [           3:0]                 start_len,
    output logic                                      record_end,
    output logic                                      beat_send,
    output logic                                      beat_drop,
    output logic     [AXI_DATA_W-1:0]                 m_axi_wdata,
    output logic                                      m_axi_wlast,
    output logic                                      m_axi_wvalid,
    input  logic                                      m_axi_wready,
    output logic                                      corrected,
    output logic                                      uncorrectable,
    output logic                                      error_slot,
    input  inj_req_t                                  inj,
    output logic                                      inj_done
);

  localparam int unsigned ORDER_W = SOURCE_W + 4 + 1 + 1;
  localparam int unsigned ORDER_CODE_W = ORDER_W + RAM_CHECK_W;
  localparam logic [SOURCE_W-1:0] SOURCE_RECORD = SOURCE_W'(SOURCES);

  // Bursts in grant order
  logic [              ORDER_W-1:0] order_rdata;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic [         ORDER_CODE_W-1:0] order_inject;
  logic                             order_broken;

  klt_inj_mask #(
      .CODE_W(ORDER_CODE_W),
      .TARGET(INJ_DMA_W_ORDER)
  ) u_inj (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(order_push),
      .mask (order_inject),
      .done (inj_done)
  );

  klt_fifo #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH(ORDER_W),
      .ECC  (1'b1)
  ) u_w_order (
      .clk          (clk),
      .rst          (rst),
      .clear        (1'b0),
      .push         (order_push),
      .wdata        ({order_source, order_len, order_discard, order_slot}),
      .inject       (order_inject),
      .full         (order_full),
      .pop          (order_pop),
      .rdata        (order_rdata),
      .empty        (order_empty),
      .count        (order_count),
      .corrected    (corrected),
      .uncorrectable(order_broken)
  );

  assign uncorrectable = order_broken;

  // Keep a failed head entry flagged until it leaves
  logic head_broken;
  logic broken_held;

  assign head_broken = (order_broken || broken_held) && !order_empty;

  always_ff @(posedge clk) begin
    if (rst) begin
      broken_held <= 1'b0;
    end else begin
      broken_held <= head_broken && !order_pop;
    end
  end

  // Walk the head burst beat by beat
  logic [SOURCE_W-1:0] head_source;
  logic [         3:0] head_len;
  logic                head_discard;
  logic                head_slot;
  logic [         3:0] beats_left;
  logic                burst_discard;
  logic                w_free;
  logic                source_ready;
  logic                beat_take;
  logic                burst_last_beat;

  assign {head_source, head_len, head_discard, head_slot} = order_rdata;
  assign error_slot = head_slot;
  assign order_pop = !burst_active && !order_empty;

  // Take a failed entry of a sent burst from the ledger. A failed entry that
  // the ledger does not hold was a dropped burst: it is passed over and its
  // words stay in the FIFO until the DMA drains.
  logic use_ledger;

  assign use_ledger = head_broken && ledger_sent;
  assign burst_start = order_pop && (!head_broken || ledger_sent);
  assign ledger_take = order_pop && (head_broken ? ledger_sent : !head_discard);
  assign start_len = use_ledger ? ledger_len : head_len;
  assign w_free = !m_axi_wvalid || m_axi_wready;
  assign beat_send = burst_active && !burst_discard && w_free && source_ready;
  assign beat_drop = burst_active && burst_discard && source_ready;
  assign beat_take = beat_send || beat_drop;
  assign burst_last_beat = (beats_left == '0);
  assign record_end = beat_send && burst_last_beat && (burst_source == SOURCE_RECORD);

  always_comb begin
    source_ready = (burst_source == SOURCE_RECORD);
    for (int source = 0; source < SOURCES; source++) begin
      data_pop[source] = (beat_take && (burst_source == SOURCE_W'(source))) || purge[source];
      if (burst_source == SOURCE_W'(source)) begin
        source_ready = !data_empty[source];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      burst_active <= 1'b0;
      record_phase <= 1'b0;
    end else if (order_pop) begin
      burst_active <= burst_start;
      record_phase <= 1'b0;
    end else if (beat_take) begin
      burst_active <= !burst_last_beat;
      record_phase <= !record_phase;
    end
  end

  always_ff @(posedge clk) begin
    if (order_pop) begin
      burst_source  <= use_ledger ? ledger_source : head_source;
      beats_left    <= start_len;
      burst_discard <= head_discard && !use_ledger;
      record_slot   <= use_ledger ? ledger_slot : head_slot;
    end else if (beat_take) begin
      beats_left <= beats_left - 1'b1;
    end
  end

  // Load the W register
  logic [AXI_DATA_W-1:0] beat;

  always_comb begin
    beat = record_beat;
    for (int source = 0; source < SOURCES; source++) begin
      if (burst_source == SOURCE_W'(source)) begin
        beat = data_rdata[source];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      m_axi_wvalid <= 1'b0;
    end else if (beat_send) begin
      m_axi_wvalid <= 1'b1;
    end else if (m_axi_wready) begin
      m_axi_wvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_send) begin
      m_axi_wlast <= burst_last_beat;
      m_axi_wdata <= beat;
    end
  end

  logic unused_count;
  assign unused_count = ^order_count;

endmodule
