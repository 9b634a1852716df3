// DMA write master

module klt_dma
  import klt_pkg::*;
  import klt_dma_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH  = DMA_FIFO_DEPTH,
    parameter int unsigned BURST_DEPTH = DMA_BURST_DEPTH,
    parameter int unsigned STATS_DEPTH = 32,
    parameter int unsigned ORDER_DEPTH = 32,
    // A shorter statistics block serves the formal proof only
    parameter int unsigned BLOCK_WORDS = STATS_WORDS
) (
    input  logic                              clk,
    input  logic                              rst,
    input  geom_cfg_t                         geom,
    input  dma_cfg_t                          cfg,
           klt_frame_if.unit                  frame,
           klt_desc_if.dma                    desc,
           klt_tnr_if.dma                     tnr,
           klt_pix_if.snk                     y_in,
           klt_pix_if.snk                     uv_in,
           klt_stats_if.dma                   stats,
    output logic             [  AXI_ID_W-1:0] m_axi_awid,
    output logic             [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic             [           7:0] m_axi_awlen,
    output logic             [           2:0] m_axi_awsize,
    output logic             [           1:0] m_axi_awburst,
    output logic             [           3:0] m_axi_awcache,
    output logic             [           2:0] m_axi_awprot,
    output logic                              m_axi_awvalid,
    input  logic                              m_axi_awready,
    output logic             [AXI_DATA_W-1:0] m_axi_wdata,
    output logic             [          15:0] m_axi_wstrb,
    output logic                              m_axi_wlast,
    output logic                              m_axi_wvalid,
    input  logic                              m_axi_wready,
    input  logic             [  AXI_ID_W-1:0] m_axi_bid,
    input  logic             [           1:0] m_axi_bresp,
    input  logic                              m_axi_bvalid,
    output logic                              m_axi_bready,
           klt_fault_if.src                   fault,
    input  inj_req_t                          inj,
    output logic                              inj_done
);

  localparam int unsigned STATS_COUNT_W = $clog2(STATS_DEPTH + 1);

  // Frame slots
  slot_cfg_t [   DMA_SLOTS-1:0]                            slot_cfg;
  slot_cfg_t                                               input_cfg;
  logic      [   DMA_SLOTS-1:0]                            used;
  logic      [   DMA_SLOTS-1:0]                            aborted;
  logic      [   DMA_SLOTS-1:0]                            bus_failed;
  logic      [   DMA_SLOTS-1:0]                            timed_out;
  logic      [   DMA_SLOTS-1:0]                            stats_written;
  logic      [   DMA_SLOTS-1:0]                            stats_failed;
  logic      [   DMA_SLOTS-1:0]                            status_take;
  logic                                                    input_ptr;
  logic                                                    record_ptr;
  logic                                                    record_ready;
  logic                                                    y_end;
  logic                                                    uv_end;
  logic      [            31:0]                            y_crc;
  logic      [            31:0]                            uv_crc;

  // Planes
  logic      [DATA_SOURCES-1:0]                            data_push;
  logic      [DATA_SOURCES-1:0]                            data_pop;
  logic      [DATA_SOURCES-1:0][      AXI_DATA_W-1:0]      data_rdata;
  logic      [DATA_SOURCES-1:0]                            data_empty;
  logic      [DATA_SOURCES-1:0][DMA_FIFO_COUNT_W-1:0]      data_count;
  logic      [      PLANES-1:0]                            plane_active;
  logic      [      PLANES-1:0]                            plane_abort;
  logic      [      PLANES-1:0]                            burst_pop;
  logic      [      PLANES-1:0]                            burst_valid;
  logic      [      PLANES-1:0][ DMA_WORD_ADDR_W-1:0]      burst_addr;
  logic      [      PLANES-1:0][                 3:0]      burst_len;
  logic      [      PLANES-1:0]                            burst_slot;
  logic      [      PLANES-1:0]                            burst_leave;
  logic      [      PLANES-1:0]                            burst_push;
  logic      [      PLANES-1:0]                            burst_push_slot;
  logic      [      PLANES-1:0][                 2:0]      plane_fixed;
  logic      [      PLANES-1:0]                            plane_broken;
  logic      [      PLANES-1:0][       DMA_SLOTS-1:0][2:0] plane_slot_fixed;
  logic      [      PLANES-1:0][       DMA_SLOTS-1:0]      plane_slot_broken;
  logic      [   DMA_SLOTS-1:0]                            slot_open;
  logic      [      PLANES-1:0]                            plane_inj_done;
  logic      [      PLANES-1:0]                            plane_entry_broken;
  logic      [   DMA_SLOTS-1:0]                            record_sent;
  logic                                                    entry_broken;
  logic                                                    resync;
  logic      [DATA_SOURCES-1:0]                            purge;


  klt_dma_plane #(
      .FIFO_DEPTH  (FIFO_DEPTH),
      .BURST_DEPTH (BURST_DEPTH),
      .TARGET      (INJ_DMA_Y_FIFO),
      .QUEUE_TARGET(INJ_DMA_Y_BURST)
  ) u_y (
      .clk            (clk),
      .rst            (rst),
      .in             (y_in),
      .purge          (desc.abort),
      .active         (plane_active[SOURCE_Y]),
      .slot           (input_ptr),
      .format         (input_cfg.format),
      .base           (input_cfg.y_base),
      .stride         (input_cfg.y_stride),
      .rows           (input_cfg.height),
      .width          (input_cfg.width),
      .abort_input    (plane_abort[SOURCE_Y]),
      .frame_done     (y_end),
      .crc            (y_crc),
      .data_push      (data_push[SOURCE_Y]),
      .data_pop       (data_pop[SOURCE_Y]),
      .data_rdata     (data_rdata[SOURCE_Y]),
      .data_empty     (data_empty[SOURCE_Y]),
      .data_count     (data_count[SOURCE_Y]),
      .burst_pop      (burst_pop[SOURCE_Y]),
      .burst_valid    (burst_valid[SOURCE_Y]),
      .burst_addr     (burst_addr[SOURCE_Y]),
      .burst_len      (burst_len[SOURCE_Y]),
      .burst_slot     (burst_slot[SOURCE_Y]),
      .burst_leave    (burst_leave[SOURCE_Y]),
      .burst_push     (burst_push[SOURCE_Y]),
      .burst_push_slot(burst_push_slot[SOURCE_Y]),
      .corrected      (plane_fixed[SOURCE_Y]),
      .uncorrectable  (plane_broken[SOURCE_Y]),
      .slot_fixed     (plane_slot_fixed[SOURCE_Y]),
      .slot_broken    (plane_slot_broken[SOURCE_Y]),
      .entry_broken   (plane_entry_broken[SOURCE_Y]),
      .inj            (inj),
      .inj_done       (plane_inj_done[SOURCE_Y])
  );

  klt_dma_plane #(
      .FIFO_DEPTH  (FIFO_DEPTH),
      .BURST_DEPTH (BURST_DEPTH),
      .TARGET      (INJ_DMA_UV_FIFO),
      .QUEUE_TARGET(INJ_DMA_UV_BURST)
  ) u_uv (
      .clk            (clk),
      .rst            (rst),
      .in             (uv_in),
      .purge          (desc.abort),
      .active         (plane_active[SOURCE_UV]),
      .slot           (input_ptr),
      .format         (input_cfg.format),
      .base           (input_cfg.uv_base),
      .stride         (input_cfg.uv_stride),
      .rows           (input_cfg.height >> 1),
      .width          (input_cfg.width),
      .abort_input    (plane_abort[SOURCE_UV]),
      .frame_done     (uv_end),
      .crc            (uv_crc),
      .data_push      (data_push[SOURCE_UV]),
      .data_pop       (data_pop[SOURCE_UV]),
      .data_rdata     (data_rdata[SOURCE_UV]),
      .data_empty     (data_empty[SOURCE_UV]),
      .data_count     (data_count[SOURCE_UV]),
      .burst_pop      (burst_pop[SOURCE_UV]),
      .burst_valid    (burst_valid[SOURCE_UV]),
      .burst_addr     (burst_addr[SOURCE_UV]),
      .burst_len      (burst_len[SOURCE_UV]),
      .burst_slot     (burst_slot[SOURCE_UV]),
      .burst_leave    (burst_leave[SOURCE_UV]),
      .burst_push     (burst_push[SOURCE_UV]),
      .burst_push_slot(burst_push_slot[SOURCE_UV]),
      .corrected      (plane_fixed[SOURCE_UV]),
      .uncorrectable  (plane_broken[SOURCE_UV]),
      .slot_fixed     (plane_slot_fixed[SOURCE_UV]),
      .slot_broken    (plane_slot_broken[SOURCE_UV]),
      .entry_broken   (plane_entry_broken[SOURCE_UV]),
      .inj            (inj),
      .inj_done       (plane_inj_done[SOURCE_UV])
  );

  // Statistics block of the record frame
  logic                       stats_start;
  logic                       stats_skip;
  logic                       stats_finished;
  logic                       stats_complete;
  logic                       stats_error;
  logic [                1:0] stats_read_fixed;
  logic [               31:0] stats_crc;
  logic                       stats_busy;
  logic                       stats_request;
  logic [DMA_WORD_ADDR_W-1:0] stats_addr;
  logic [                3:0] stats_len;
  logic                       stats_clear;
  logic [  STATS_COUNT_W-1:0] stats_count;
  logic [                1:0] stats_fixed;
  logic                       stats_broken;
  logic                       stats_inj_done;
  logic [     REQUESTERS-1:0] grant;

  klt_dma_stats #(
      .FIFO_DEPTH (STATS_DEPTH),
      .BLOCK_WORDS(BLOCK_WORDS)
  ) u_stats (
      .clk          (clk),
      .rst          (rst),
      .stats        (stats),
      .start        (stats_start),
      .skip         (stats_skip),
      .stop         (aborted[record_ptr]),
      .base         (slot_cfg[record_ptr].stats_base),
      .finished     (stats_finished),
      .written      (stats_complete),
      .read_error   (stats_error),
      .read_fixed   (stats_read_fixed),
      .crc          (stats_crc),
      .busy         (stats_busy),
      .request      (stats_request),
      .burst_addr   (stats_addr),
      .burst_len    (stats_len),
      .grant        (grant[SOURCE_STATS]),
      .data_push    (data_push[SOURCE_STATS]),
      .data_pop     (data_pop[SOURCE_STATS]),
      .data_rdata   (data_rdata[SOURCE_STATS]),
      .data_empty   (data_empty[SOURCE_STATS]),
      .data_count   (stats_count),
      .data_clear   (stats_clear),
      .corrected    (stats_fixed),
      .uncorrectable(stats_broken),
      .inj          (inj),
      .inj_done     (stats_inj_done)
  );

  assign data_count[SOURCE_STATS] = DMA_FIFO_COUNT_W'(stats_count);

  // Collect the readout's corrections and errors for the record frame
  logic [2:0] readout_fixed;
  logic       readout_error;

  assign readout_fixed = 3'(stats_read_fixed) + 3'(stats_fixed[0]) + 3'(stats_fixed[1]);
  assign readout_error = stats_error || stats_broken;

  // Requests to the arbiter
  logic [REQUESTERS-1:0]                      request;
  logic [REQUESTERS-1:0]                      discard;
  logic [REQUESTERS-1:0][DMA_WORD_ADDR_W-1:0] request_addr;
  logic [REQUESTERS-1:0][                3:0] request_len;
  logic [REQUESTERS-1:0]                      request_slot;
  logic [AXI_ADDR_W-1:0]                      record_addr;

  assign record_addr = slot_cfg[record_ptr].meta_base
      + AXI_ADDR_W'({slot_cfg[record_ptr].frame_count[3:0], 5'b0});

  always_comb begin
    for (int plane = 0; plane < PLANES; plane++) begin
      request[plane]      = burst_valid[plane];
      discard[plane]      = aborted[burst_slot[plane]] || entry_broken;
      request_addr[plane] = burst_addr[plane];
      request_len[plane]  = burst_len[plane];
      request_slot[plane] = burst_slot[plane];
    end
    request[SOURCE_STATS]       = stats_request && !entry_broken;
    discard[SOURCE_STATS]       = 1'b0;
    request_addr[SOURCE_STATS]  = stats_addr;
    request_len[SOURCE_STATS]   = stats_len;
    request_slot[SOURCE_STATS]  = record_ptr;
    request[SOURCE_RECORD]      = record_ready;
    discard[SOURCE_RECORD]      = 1'b0;
    request_addr[SOURCE_RECORD] = record_addr[AXI_ADDR_W-1:4];
    request_len[SOURCE_RECORD]  = 4'd1;
    request_slot[SOURCE_RECORD] = record_ptr;
  end

  // Issue and responses
  logic                     issue;
  logic                     issue_discard;
  logic [     SOURCE_W-1:0] issue_source;
  logic                     issue_slot;
  logic [              3:0] issue_len;
  logic                     order_full;
  logic                     order_empty;
  logic                     response;
  logic                     response_error;
  logic [     SOURCE_W-1:0] response_source;
  logic                     response_slot;
  logic                     timeout;
  logic                     timeout_slot;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic                     b_order_fixed;
  logic                     b_order_broken;
  logic                     b_order_inj_done;
  logic [     SOURCE_W-1:0] ledger_b_source;
  logic [              3:0] ledger_b_len;
  logic                     ledger_b_slot;

  klt_dma_issue #(
      .REQUESTERS(REQUESTERS),
      .SOURCE_W  (SOURCE_W)
  ) u_issue (
      .clk            (clk),
      .rst            (rst),
      .request        (request),
      .discard        (discard),
      .request_addr   (request_addr),
      .request_len    (request_len),
      .request_slot   (request_slot),
      .order_full     (order_full),
      .grant          (grant),
      .issue          (issue),
      .issue_discard  (issue_discard),
      .issue_source   (issue_source),
      .issue_slot     (issue_slot),
      .issue_len      (issue_len),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .resp_limit     (cfg.resp_limit),
      .ledger_source  (ledger_b_source),
      .ledger_slot    (ledger_b_slot),
      .response       (response),
      .response_error (response_error),
      .response_source(response_source),
      .response_slot  (response_slot),
      .timeout        (timeout),
      .timeout_slot   (timeout_slot),
      .outstanding    (outstanding),
      .corrected      (b_order_fixed),
      .uncorrectable  (b_order_broken),
      .inj            (inj),
      .inj_done       (b_order_inj_done)
  );

  assign burst_pop = grant[PLANES-1:0];

  assign m_axi_awid    = '0;
  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_wstrb   = '1;

  // Write data
  logic                  burst_active;
  logic [  SOURCE_W-1:0] burst_source;
  logic                  beat_send;
  logic                  beat_drop;
  logic                  burst_record_slot;
  logic                  beat_phase;
  logic [AXI_DATA_W-1:0] record_beat;
  logic                  w_order_fixed;
  logic                  w_order_broken;
  logic                  w_order_slot;
  logic                  w_order_inj_done;
  logic                  order_pop;
  logic                  burst_start;
  logic [           3:0] start_len;
  logic                  record_end;
  logic                  ledger_sent;
  logic [  SOURCE_W-1:0] ledger_w_source;
  logic [           3:0] ledger_w_len;
  logic                  ledger_w_slot;
  logic                  ledger_take;
  logic                  ledger_fixed;
  logic                  ledger_broken;
  logic                  ledger_error_slot;
  logic                  ledger_inj_done;

  // Source, length and slot of every burst sent on AW, out of reach of the order queues
  klt_dma_ledger #(
      .SOURCE_W   (SOURCE_W),
      .ORDER_DEPTH(ORDER_DEPTH)
  ) u_ledger (
      .clk          (clk),
      .rst          (rst),
      .order_push   (issue),
      .sent         (issue && !issue_discard),
      .source       (issue_source),
      .len          (issue_len),
      .slot         (issue_slot),
      .order_pop    (order_pop),
      .w_take       (ledger_take),
      .head_sent    (ledger_sent),
      .w_source     (ledger_w_source),
      .w_len        (ledger_w_len),
      .w_slot       (ledger_w_slot),
      .response     (response),
      .b_source     (ledger_b_source),
      .b_len        (ledger_b_len),
      .b_slot       (ledger_b_slot),
      .corrected    (ledger_fixed),
      .uncorrectable(ledger_broken),
      .error_slot   (ledger_error_slot),
      .inj          (inj),
      .inj_done     (ledger_inj_done)
  );

  klt_dma_write #(
      .SOURCES    (DATA_SOURCES),
      .SOURCE_W   (SOURCE_W),
      .ORDER_DEPTH(ORDER_DEPTH)
  ) u_write (
      .clk          (clk),
      .rst          (rst),
      .order_push   (issue),
      .order_discard(issue_discard),
      .order_source (issue_source),
      .order_slot   (issue_slot),
      .order_len    (issue_len),
      .order_full   (order_full),
      .order_empty  (order_empty),
      .order_pop    (order_pop),
      .ledger_sent  (ledger_sent),
      .ledger_source(ledger_w_source),
      .ledger_len   (ledger_w_len),
      .ledger_slot  (ledger_w_slot),
      .ledger_take  (ledger_take),
      .purge        (purge),
      .data_rdata   (data_rdata),
      .data_empty   (data_empty),
      .data_pop     (data_pop),
      .record_slot  (burst_record_slot),
      .record_phase (beat_phase),
      .record_beat  (record_beat),
      .burst_active (burst_active),
      .burst_source (burst_source),
      .burst_start  (burst_start),
      .start_len    (start_len),
      .record_end   (record_end),
      .beat_send    (beat_send),
      .beat_drop    (beat_drop),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .corrected    (w_order_fixed),
      .uncorrectable(w_order_broken),
      .error_slot   (w_order_slot),
      .inj          (inj),
      .inj_done     (w_order_inj_done)
  );

  // Place each correction and double-bit error with the frame of its word.
  // A failed queue entry names no frame, so it marks every frame whose
  // record beats are still to be sent.
  logic [DMA_SLOTS-1:0][3:0] slot_fixed;
  logic [DMA_SLOTS-1:0]      slot_broken;
  logic                      record_entry;
  logic                      late_fixed;

  assign record_entry = response_source == SOURCE_W'(SOURCE_RECORD);
  assign late_fixed   = b_order_fixed && record_entry;
  assign entry_broken = |plane_entry_broken || w_order_broken || b_order_broken || ledger_broken;

  always_comb begin
    for (int slot = 0; slot < DMA_SLOTS; slot++) begin
      slot_fixed[slot] = 4'(plane_slot_fixed[SOURCE_Y][slot])
          + 4'(plane_slot_fixed[SOURCE_UV][slot])
          + 4'(w_order_fixed && (w_order_slot == 1'(slot)))
          + 4'(ledger_fixed && (ledger_error_slot == 1'(slot)))
          + 4'(b_order_fixed && !record_entry && (response_slot == 1'(slot)))
          + ((record_ptr == 1'(slot)) ? 4'(readout_fixed) : 4'd0);
      slot_broken[slot] = plane_slot_broken[SOURCE_Y][slot] || plane_slot_broken[SOURCE_UV][slot]
          || ((record_ptr == 1'(slot)) && readout_error)
          || (entry_broken && used[slot] && !record_sent[slot]);
    end
  end

  // Drain after a failed queue entry. No descriptor is taken until every
  // held frame has its record answered, then the words that a passed-over
  // entry left behind are popped, so the next frame starts on empty FIFOs.
  logic drain;

  assign drain = resync && (used == '0) && order_empty && !burst_active && !stats_busy;
  assign purge = drain ? ~data_empty : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      resync <= 1'b0;
    end else if (entry_broken) begin
      resync <= 1'b1;
    end else if (drain && (data_empty == '1)) begin
      resync <= 1'b0;
    end
  end

  // Slot bookkeeping
  klt_dma_slots #(
      .BURST_DEPTH(BURST_DEPTH)
  ) u_slots (
      .clk            (clk),
      .rst            (rst),
      .geom           (geom),
      .cfg            (cfg),
      .desc           (desc),
      .y_end          (y_end),
      .uv_end         (uv_end),
      .burst_push     (burst_push),
      .burst_push_slot(burst_push_slot),
      .burst_pop      (burst_leave),
      .burst_slot     (burst_slot),
      .issue          (issue),
      .issue_discard  (issue_discard),
      .issue_slot     (issue_slot),
      .record_grant   (grant[SOURCE_RECORD]),
      .record_end     (record_end),
      .record_end_slot(burst_record_slot),
      .hold           (resync || entry_broken),
      .response       (response),
      .response_error (response_error),
      .response_source(response_source),
      .response_slot  (response_slot),
      .timeout        (timeout),
      .timeout_slot   (timeout_slot),
      .stats_busy     (stats_busy),
      .broken         (slot_broken),
      .stats_finished (stats_finished),
      .stats_complete (stats_complete),
      .slot_cfg       (slot_cfg),
      .input_cfg      (input_cfg),
      .used           (used),
      .aborted        (aborted),
      .bus_failed     (bus_failed),
      .timed_out      (timed_out),
      .record_sent    (record_sent),
      .stats_written  (stats_written),
      .stats_failed   (stats_failed),
      .status_take    (status_take),
      .slot_open      (slot_open),
      .input_ptr      (input_ptr),
      .record_ptr     (record_ptr),
      .plane_active   (plane_active),
      .plane_abort    (plane_abort),
      .stats_start    (stats_start),
      .stats_skip     (stats_skip),
      .record_ready   (record_ready)
  );

  // Records
  logic                       test_fault;
  logic                       record_done;
  logic [DMA_SLOTS-1:0][31:0] kept_crc_y;
  logic [DMA_SLOTS-1:0][31:0] kept_crc_uv;

  assign record_done = response && (response_source == SOURCE_W'(SOURCE_RECORD));

  klt_dma_record u_record (
      .clk           (clk),
      .rst           (rst),
      .desc          (desc),
      .status_take   (status_take),
      .slot_cfg      (slot_cfg),
      .aborted       (aborted),
      .bus_failed    (bus_failed),
      .timed_out     (timed_out),
      .stats_written (stats_written),
      .stats_failed  (stats_failed),
      .input_ptr     (input_ptr),
      .y_end         (y_end),
      .uv_end        (uv_end),
      .y_crc         (y_crc),
      .uv_crc        (uv_crc),
      .stats_crc     (stats_crc),
      .used          (used),
      .slot_open     (slot_open),
      .slot_fixed    (slot_fixed),
      .slot_broken   (slot_broken),
      .late_fixed    (late_fixed),
      .record_ptr    (record_ptr),
      .record_grant  (grant[SOURCE_RECORD]),
      .record_done   (record_done),
      .response      (response),
      .response_error(response_error),
      .response_slot (response_slot),
      .beat_slot     (burst_record_slot),
      .beat_phase    (beat_phase),
      .record_beat   (record_beat),
      .kept_crc_y    (kept_crc_y),
      .kept_crc_uv   (kept_crc_uv),
      .test_fault    (test_fault)
  );

  // Answered rows and CRCs of the reference frame
  format_e [DMA_SLOTS-1:0]               slot_format;
  logic    [DMA_SLOTS-1:0][ WIDTH_W-1:0] slot_width;
  logic    [   PLANES-1:0][HEIGHT_W-1:0] rows_ok;

  always_comb begin
    for (int slot = 0; slot < DMA_SLOTS; slot++) begin
      slot_format[slot] = slot_cfg[slot].format;
      slot_width[slot]  = slot_cfg[slot].width;
    end
  end

  klt_dma_rows u_rows (
      .clk            (clk),
      .rst            (rst),
      .format         (slot_format),
      .width          (slot_width),
      .slot_open      (slot_open),
      .entry_broken   (entry_broken),
      .response       (response),
      .response_error (response_error),
      .response_source(response_source),
      .response_slot  (response_slot),
      .response_len   (ledger_b_len),
      .slot_crc_y     (kept_crc_y),
      .slot_crc_uv    (kept_crc_uv),
      .rows_ok        (rows_ok),
      .crc_y          (tnr.crc_y),
      .crc_uv         (tnr.crc_uv)
  );

  assign tnr.y_rows_ok  = rows_ok[SOURCE_Y];
  assign tnr.uv_rows_ok = rows_ok[SOURCE_UV];

  // Faults and corrected counts
  logic [CORR_W-1:0] fixed_total;
  logic              data_broken;
  logic              bus_fault;
  logic              timeout_fault;

  always_comb begin
    fixed_total = CORR_W'(plane_fixed[SOURCE_Y]) + CORR_W'(plane_fixed[SOURCE_UV])
        + CORR_W'(stats_fixed[0]) + CORR_W'(stats_fixed[1]) + CORR_W'(w_order_fixed)
        + CORR_W'(b_order_fixed) + CORR_W'(ledger_fixed);
    data_broken = |plane_broken || stats_broken || w_order_broken || b_order_broken
        || ledger_broken;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      bus_fault     <= 1'b0;
      timeout_fault <= 1'b0;
    end else begin
      bus_fault     <= response && response_error;
      timeout_fault <= timeout;
    end
  end

  always_comb begin
    fault.corrected = fixed_total;
    fault.fault = '0;
    fault.fault[FLT_ECC_DATA] = data_broken;
    fault.fault[FLT_BUS_ERROR] = bus_fault;
    fault.fault[FLT_BUS_TIMEOUT] = timeout_fault;
    fault.fault[FLT_TEST_FRAME] = test_fault;
  end

  // Report the order queue and ledger flips a cycle late, because they are applied at a grant
  // and the arbiter path must not run on into the register block. The mask is spent by then.
  logic order_inj_done;

  always_ff @(posedge clk) begin
    if (rst) begin
      order_inj_done <= 1'b0;
    end else begin
      order_inj_done <= w_order_inj_done || b_order_inj_done || ledger_inj_done;
    end
  end

  assign inj_done = |plane_inj_done || stats_inj_done || order_inj_done;

  // Idle
  logic idle;

  assign idle = (used == '0) && (data_empty == '1) && (burst_valid == '0) && (outstanding == '0)
      && order_empty && !burst_active && !m_axi_awvalid && !m_axi_wvalid && !stats_busy && !resync;
  assign desc.idle = idle;
  assign frame.idle = idle;

  logic unused_flush;
  assign unused_flush = frame.flush;

  logic unused_bits;
  assign unused_bits = ^{m_axi_bid, geom.bayer, input_cfg, stats_clear, data_push, data_count,
                         record_addr[3:0], burst_source, beat_send, beat_drop, burst_start,
                         start_len};

endmodule
