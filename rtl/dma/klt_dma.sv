// DMA write master

module klt_dma
  import klt_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH  = DMA_FIFO_DEPTH,
    parameter int unsigned BURST_DEPTH = DMA_BURST_DEPTH
) (
    input  logic                              clk,
    input  logic                              rst,
    input  geom_cfg_t                         geom,
    input  dma_cfg_t                          cfg,
           klt_frame_if.unit                  frame,
           klt_desc_if.dma                    desc,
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

  localparam int unsigned PLANES = 2;
  localparam int unsigned PLANE_Y = 0;
  localparam int unsigned PLANE_UV = 1;
  localparam int unsigned SOURCE_RECORD = 2;
  localparam int unsigned REQUESTERS = 3;
  localparam int unsigned OUTSTANDING_W = $clog2(DMA_MAX_OUTSTANDING + 1);
  localparam int unsigned QUEUED_W = $clog2(2 * BURST_DEPTH + 1);
  localparam int unsigned W_ORDER_DEPTH = 32;
  localparam int unsigned W_ORDER_W = 2 + 4 + 1 + 1;
  localparam int unsigned B_ORDER_W = 2;
  localparam int unsigned WAIT_W = 17;

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [31:0]           frame_count;
    logic [AXI_ADDR_W-1:0] y_base;
    logic [AXI_ADDR_W-1:0] uv_base;
    logic [15:0]           y_stride;
    logic [15:0]           uv_stride;
    logic [AXI_ADDR_W-1:0] meta_base;
    format_e               format;
    logic [WIDTH_W-1:0]    width;
    logic [HEIGHT_W-1:0]   height;
  } slot_cfg_t;

  // Slot state
  logic      [DMA_SLOTS-1:0]                    used;
  slot_cfg_t [DMA_SLOTS-1:0]                    slot_cfg;
  logic      [DMA_SLOTS-1:0]                    aborted;
  logic      [DMA_SLOTS-1:0]                    bus_failed;
  logic      [DMA_SLOTS-1:0]                    timed_out;
  logic      [DMA_SLOTS-1:0]                    y_done;
  logic      [DMA_SLOTS-1:0]                    uv_done;
  logic      [DMA_SLOTS-1:0]                    abort_sent;
  logic      [DMA_SLOTS-1:0]                    status_seen;
  logic      [DMA_SLOTS-1:0]                    record_issued;
  logic      [DMA_SLOTS-1:0][             31:0] crc_y;
  logic      [DMA_SLOTS-1:0][             31:0] crc_uv;
  logic      [DMA_SLOTS-1:0][             31:0] status_word;
  logic      [DMA_SLOTS-1:0][             31:0] corrected_count;
  logic      [DMA_SLOTS-1:0][      FAULT_W-1:0] fault_flags;
  logic      [DMA_SLOTS-1:0][OUTSTANDING_W-1:0] slot_outstanding;
  logic      [DMA_SLOTS-1:0][     QUEUED_W-1:0] slot_queued;

  logic                                         alloc_ptr;
  logic                                         input_ptr;
  logic                                         record_ptr;

  // Accept nothing in reset
  logic                                         running;

  always_ff @(posedge clk) begin
    if (rst) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Descriptor intake
  logic desc_take;

  assign desc.desc_ready = running && !used[alloc_ptr];
  assign desc_take = desc.desc_valid && desc.desc_ready;
  assign desc.status_ready = running;

  // Input frame
  logic             input_active;
  logic             input_complete;
  logic             abort_input;
  logic             y_end;
  logic             uv_end;
  logic      [31:0] y_crc;
  logic      [31:0] uv_crc;
  slot_cfg_t        input_cfg;

  assign input_complete = used[input_ptr] && y_done[input_ptr] && uv_done[input_ptr];
  assign input_active = used[input_ptr] && !abort_sent[input_ptr];
  assign abort_input = used[input_ptr] && aborted[input_ptr] && !abort_sent[input_ptr]
      && !(y_done[input_ptr] && uv_done[input_ptr]);

  // Hold the input slot's settings in flops, so the slot select stays out of the plane paths
  slot_cfg_t taken_cfg;
  logic      input_next;

  always_comb begin
    taken_cfg.tag         = desc.desc_tag;
    taken_cfg.frame_count = desc.desc_frame;
    taken_cfg.y_base      = cfg.y_base;
    taken_cfg.uv_base     = cfg.uv_base;
    taken_cfg.y_stride    = cfg.y_stride;
    taken_cfg.uv_stride   = cfg.uv_stride;
    taken_cfg.meta_base   = cfg.meta_base;
    taken_cfg.format      = cfg.format;
    taken_cfg.width       = geom.width;
    taken_cfg.height      = geom.height;
  end

  assign input_next = input_complete ? !input_ptr : input_ptr;

  always_ff @(posedge clk) begin
    if (desc_take && (alloc_ptr == input_next)) begin
      input_cfg <= taken_cfg;
    end else begin
      input_cfg <= slot_cfg[input_next];
    end
  end

  // Planes
  logic [PLANES-1:0]                       plane_active;
  logic [PLANES-1:0]                       plane_abort;
  logic [PLANES-1:0]                       data_push;
  logic [PLANES-1:0]                       data_pop;
  logic [PLANES-1:0][      AXI_DATA_W-1:0] data_rdata;
  logic [PLANES-1:0]                       data_empty;
  logic [PLANES-1:0][DMA_FIFO_COUNT_W-1:0] data_count;
  logic [PLANES-1:0]                       burst_pop;
  logic [PLANES-1:0]                       burst_valid;
  logic [PLANES-1:0][ DMA_WORD_ADDR_W-1:0] burst_addr;
  logic [PLANES-1:0][                 3:0] burst_len;
  logic [PLANES-1:0]                       burst_slot;
  logic [PLANES-1:0]                       burst_push;
  logic [PLANES-1:0]                       burst_push_slot;
  logic [PLANES-1:0][                 2:0] plane_fixed;
  logic [PLANES-1:0]                       plane_broken;

  assign plane_active[PLANE_Y]  = input_active && !y_done[input_ptr];
  assign plane_active[PLANE_UV] = input_active && !uv_done[input_ptr];
  assign plane_abort[PLANE_Y]   = abort_input && !y_done[input_ptr];
  assign plane_abort[PLANE_UV]  = abort_input && !uv_done[input_ptr];

  klt_dma_plane #(
      .FIFO_DEPTH (FIFO_DEPTH),
      .BURST_DEPTH(BURST_DEPTH)
  ) u_y (
      .clk            (clk),
      .rst            (rst),
      .in             (y_in),
      .active         (plane_active[PLANE_Y]),
      .slot           (input_ptr),
      .format         (input_cfg.format),
      .base           (input_cfg.y_base),
      .stride         (input_cfg.y_stride),
      .rows           (input_cfg.height),
      .width          (input_cfg.width),
      .abort_input    (plane_abort[PLANE_Y]),
      .frame_done     (y_end),
      .crc            (y_crc),
      .data_push      (data_push[PLANE_Y]),
      .data_pop       (data_pop[PLANE_Y]),
      .data_rdata     (data_rdata[PLANE_Y]),
      .data_empty     (data_empty[PLANE_Y]),
      .data_count     (data_count[PLANE_Y]),
      .burst_pop      (burst_pop[PLANE_Y]),
      .burst_valid    (burst_valid[PLANE_Y]),
      .burst_addr     (burst_addr[PLANE_Y]),
      .burst_len      (burst_len[PLANE_Y]),
      .burst_slot     (burst_slot[PLANE_Y]),
      .burst_push     (burst_push[PLANE_Y]),
      .burst_push_slot(burst_push_slot[PLANE_Y]),
      .corrected      (plane_fixed[PLANE_Y]),
      .uncorrectable  (plane_broken[PLANE_Y])
  );

  klt_dma_plane #(
      .FIFO_DEPTH (FIFO_DEPTH),
      .BURST_DEPTH(BURST_DEPTH)
  ) u_uv (
      .clk            (clk),
      .rst            (rst),
      .in             (uv_in),
      .active         (plane_active[PLANE_UV]),
      .slot           (input_ptr),
      .format         (input_cfg.format),
      .base           (input_cfg.uv_base),
      .stride         (input_cfg.uv_stride),
      .rows           (input_cfg.height >> 1),
      .width          (input_cfg.width),
      .abort_input    (plane_abort[PLANE_UV]),
      .frame_done     (uv_end),
      .crc            (uv_crc),
      .data_push      (data_push[PLANE_UV]),
      .data_pop       (data_pop[PLANE_UV]),
      .data_rdata     (data_rdata[PLANE_UV]),
      .data_empty     (data_empty[PLANE_UV]),
      .data_count     (data_count[PLANE_UV]),
      .burst_pop      (burst_pop[PLANE_UV]),
      .burst_valid    (burst_valid[PLANE_UV]),
      .burst_addr     (burst_addr[PLANE_UV]),
      .burst_len      (burst_len[PLANE_UV]),
      .burst_slot     (burst_slot[PLANE_UV]),
      .burst_push     (burst_push[PLANE_UV]),
      .burst_push_slot(burst_push_slot[PLANE_UV]),
      .corrected      (plane_fixed[PLANE_UV]),
      .uncorrectable  (plane_broken[PLANE_UV])
  );

  // Order queues for W and B
  logic                               w_order_push;
  logic [              W_ORDER_W-1:0] w_order_wdata;
  logic                               w_order_full;
  logic                               w_order_pop;
  logic [              W_ORDER_W-1:0] w_order_rdata;
  logic                               w_order_empty;
  logic                               w_order_fixed;
  logic                               w_order_broken;
  logic [$clog2(W_ORDER_DEPTH+1)-1:0] w_order_count;

  klt_fifo #(
      .DEPTH(W_ORDER_DEPTH),
      .WIDTH(W_ORDER_W),
      .ECC  (1'b1)
  ) u_w_order (
      .clk          (clk),
      .rst          (rst),
      .clear        (1'b0),
      .push         (w_order_push),
      .wdata        (w_order_wdata),
      .inject       ('0),
      .full         (w_order_full),
      .pop          (w_order_pop),
      .rdata        (w_order_rdata),
      .empty        (w_order_empty),
      .count        (w_order_count),
      .corrected    (w_order_fixed),
      .uncorrectable(w_order_broken)
  );

  logic                                     b_order_push;
  logic [                    B_ORDER_W-1:0] b_order_wdata;
  logic                                     b_order_pop;
  logic [                    B_ORDER_W-1:0] b_order_rdata;
  logic                                     b_order_empty;
  logic                                     b_order_fixed;
  logic                                     b_order_broken;
  logic                                     b_order_full;
  logic [$clog2(DMA_MAX_OUTSTANDING+1)-1:0] b_order_count;

  klt_fifo #(
      .DEPTH(DMA_MAX_OUTSTANDING),
      .WIDTH(B_ORDER_W),
      .ECC  (1'b1)
  ) u_b_order (
      .clk          (clk),
      .rst          (rst),
      .clear        (1'b0),
      .push         (b_order_push),
      .wdata        (b_order_wdata),
      .inject       ('0),
      .full         (b_order_full),
      .pop          (b_order_pop),
      .rdata        (b_order_rdata),
      .empty        (b_order_empty),
      .count        (b_order_count),
      .corrected    (b_order_fixed),
      .uncorrectable(b_order_broken)
  );

  // Record readiness
  logic record_ready;

  assign record_ready = used[record_ptr] && y_done[record_ptr] && uv_done[record_ptr]
      && status_seen[record_ptr] && !record_issued[record_ptr]
      && (slot_outstanding[record_ptr] == '0) && (slot_queued[record_ptr] == '0);

  // Arbitrate among Y, UV and the record
  logic [OUTSTANDING_W-1:0] outstanding;
  logic                     aw_free;
  logic                     issue_room;
  logic [   REQUESTERS-1:0] request;
  logic [   REQUESTERS-1:0] discard;
  logic [   REQUESTERS-1:0] grant;
  logic [              1:0] last_grant;

  assign issue_room = aw_free && (outstanding < OUTSTANDING_W'(DMA_MAX_OUTSTANDING)) && !w_order_full;

  always_comb begin
    for (int plane = 0; plane < PLANES; plane++) begin
      discard[plane] = aborted[burst_slot[plane]];
      request[plane] = burst_valid[plane] && !w_order_full && (discard[plane] || issue_room);
    end
    discard[SOURCE_RECORD] = 1'b0;
    request[SOURCE_RECORD] = record_ready && issue_room;
  end

  always_comb begin
    grant = '0;
    for (int offset = 1; offset <= REQUESTERS; offset++) begin
      logic [1:0] candidate;
      candidate = 2'((32'(last_grant) + 32'(offset)) % REQUESTERS);
      if (request[candidate] && (grant == '0)) begin
        grant[candidate] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      last_grant <= 2'(SOURCE_RECORD);
    end else begin
      for (int requester = 0; requester < REQUESTERS; requester++) begin
        if (grant[requester]) begin
          last_grant <= 2'(requester);
        end
      end
    end
  end

  // Form the granted burst
  logic                  issue;
  logic                  issue_discard;
  logic [           1:0] issue_source;
  logic                  issue_slot;
  logic [           3:0] issue_len;
  logic [AXI_ADDR_W-1:0] issue_addr;
  logic [AXI_ADDR_W-1:0] record_addr;

  assign record_addr = slot_cfg[record_ptr].meta_base
      + AXI_ADDR_W'({slot_cfg[record_ptr].frame_count[3:0], 5'b0});

  always_comb begin
    issue         = |grant;
    issue_discard = 1'b0;
    issue_source  = 2'(SOURCE_RECORD);
    issue_slot    = record_ptr;
    issue_len     = 4'd1;
    issue_addr    = record_addr;
    for (int plane = 0; plane < PLANES; plane++) begin
      if (grant[plane]) begin
        issue_discard = discard[plane];
        issue_source  = 2'(plane);
        issue_slot    = burst_slot[plane];
        issue_len     = burst_len[plane];
        issue_addr    = {burst_addr[plane], 4'b0};
      end
    end
  end

  assign burst_pop = grant[PLANES-1:0];
  assign w_order_push = issue;
  assign w_order_wdata = {issue_source, issue_len, issue_discard, issue_slot};
  assign b_order_push = issue && !issue_discard;
  assign b_order_wdata = {grant[SOURCE_RECORD], issue_slot};

  // Address channel through a register slice
  // Grant a burst only while the slice has room, which keeps AWREADY out of the
  // arbiter and the burst queues. Bursts held in the slice already count as outstanding.
  klt_skid #(
      .WIDTH(AXI_ADDR_W + 8)
  ) u_aw_slice (
      .clk      (clk),
      .rst      (rst),
      .in_valid (b_order_push),
      .in_ready (aw_free),
      .in_data  ({issue_addr, 8'(issue_len)}),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data ({m_axi_awaddr, m_axi_awlen})
  );

  assign m_axi_awid    = '0;
  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;

  // W engine
  logic                  burst_active;
  logic [           1:0] burst_source;
  logic [           3:0] beats_left;
  logic                  burst_discard;
  logic                  burst_record_slot;
  logic                  beat_phase;
  logic                  w_free;
  logic                  beat_send;
  logic                  beat_drop;
  logic                  beat_take;
  logic                  burst_last_beat;
  logic [AXI_DATA_W-1:0] record_beat;
  logic [           1:0] head_source;
  logic [           3:0] head_len;
  logic                  head_discard;
  logic                  head_slot;

  logic                  source_ready;

  assign {head_source, head_len, head_discard, head_slot} = w_order_rdata;
  assign source_ready = (burst_source == 2'(SOURCE_RECORD)) || !data_empty[burst_source[0]];
  assign w_order_pop = !burst_active && !w_order_empty;
  assign w_free = !m_axi_wvalid || m_axi_wready;
  assign beat_send = burst_active && !burst_discard && w_free && source_ready;
  assign beat_drop = burst_active && burst_discard && source_ready;
  assign beat_take = beat_send || beat_drop;
  assign burst_last_beat = (beats_left == '0);

  always_comb begin
    for (int plane = 0; plane < PLANES; plane++) begin
      data_pop[plane] = beat_take && (burst_source == 2'(plane));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      burst_active <= 1'b0;
      beat_phase   <= 1'b0;
    end else if (w_order_pop) begin
      burst_active <= 1'b1;
      beat_phase   <= 1'b0;
    end else if (beat_take) begin
      burst_active <= !burst_last_beat;
      beat_phase   <= !beat_phase;
    end
  end

  always_ff @(posedge clk) begin
    if (w_order_pop) begin
      burst_source      <= head_source;
      beats_left        <= head_len;
      burst_discard     <= head_discard;
      burst_record_slot <= head_slot;
    end else if (beat_take) begin
      beats_left <= beats_left - 1'b1;
    end
  end

  // Record beats
  always_comb begin
    if (!beat_phase) begin
      record_beat = {
        crc_uv[burst_record_slot],
        crc_y[burst_record_slot],
        status_word[burst_record_slot],
        slot_cfg[burst_record_slot].frame_count
      };
    end else begin
      record_beat = {
        32'b0,
        4'b0,
        slot_cfg[burst_record_slot].height,
        4'b0,
        slot_cfg[burst_record_slot].width,
        32'(fault_flags[burst_record_slot]),
        corrected_count[burst_record_slot]
      };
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
      if (burst_source == 2'(SOURCE_RECORD)) begin
        m_axi_wdata <= record_beat;
      end else begin
        m_axi_wdata <= data_rdata[burst_source[0]];
      end
    end
  end

  assign m_axi_wstrb = '1;

  // Responses
  logic response;
  logic response_error;
  logic response_record;
  logic response_slot;

  assign m_axi_bready = !rst;
  assign response = m_axi_bvalid && m_axi_bready && !b_order_empty;
  assign response_error = m_axi_bresp[1];
  assign {response_record, response_slot} = b_order_rdata;
  assign b_order_pop = response;

  // Response timeout
  logic [OUTSTANDING_W-1:0] awaiting;
  logic [       WAIT_W-1:0] wait_count;
  logic                     timeout;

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

  assign timeout = (awaiting != '0) && !response && (wait_count == WAIT_W'(cfg.resp_limit));

  // Outstanding count
  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(b_order_push) - OUTSTANDING_W'(response);
    end
  end

  // Slot bookkeeping
  logic record_done;

  assign record_done = response && response_record;

  always_ff @(posedge clk) begin
    if (rst) begin
      used             <= '0;
      alloc_ptr        <= 1'b0;
      input_ptr        <= 1'b0;
      record_ptr       <= 1'b0;
      aborted          <= '0;
      bus_failed       <= '0;
      timed_out        <= '0;
      y_done           <= '0;
      uv_done          <= '0;
      abort_sent       <= '0;
      status_seen      <= '0;
      record_issued    <= '0;
      slot_outstanding <= '0;
      slot_queued      <= '0;
    end else begin
      // Take a descriptor
      if (desc_take) begin
        used[alloc_ptr]          <= 1'b1;
        aborted[alloc_ptr]       <= 1'b0;
        bus_failed[alloc_ptr]    <= 1'b0;
        timed_out[alloc_ptr]     <= 1'b0;
        y_done[alloc_ptr]        <= 1'b0;
        uv_done[alloc_ptr]       <= 1'b0;
        abort_sent[alloc_ptr]    <= 1'b0;
        status_seen[alloc_ptr]   <= 1'b0;
        record_issued[alloc_ptr] <= 1'b0;
        alloc_ptr                <= !alloc_ptr;
      end

      // Mark aborts by tag
      for (int slot = 0; slot < DMA_SLOTS; slot++) begin
        if (desc.abort && used[slot] && (slot_cfg[slot].tag == desc.abort_tag)) begin
          aborted[slot] <= 1'b1;
        end
        if (desc.status_valid && used[slot] && !status_seen[slot]
            && (slot_cfg[slot].tag == desc.status_tag)) begin
          status_seen[slot] <= 1'b1;
          if (desc.status_aborted) begin
            aborted[slot] <= 1'b1;
          end
        end
      end

      // End the input frame
      if (abort_input) begin
        abort_sent[input_ptr] <= 1'b1;
      end
      if (y_end) begin
        y_done[input_ptr] <= 1'b1;
      end
      if (uv_end) begin
        uv_done[input_ptr] <= 1'b1;
      end
      if (input_complete) begin
        input_ptr <= !input_ptr;
      end

      // Count queued and outstanding bursts per slot
      for (int slot = 0; slot < DMA_SLOTS; slot++) begin
        slot_queued[slot] <= slot_queued[slot]
            + QUEUED_W'(burst_push[PLANE_Y] && (burst_push_slot[PLANE_Y] == 1'(slot)))
            + QUEUED_W'(burst_push[PLANE_UV] && (burst_push_slot[PLANE_UV] == 1'(slot)))
            - QUEUED_W'(burst_pop[PLANE_Y] && (burst_slot[PLANE_Y] == 1'(slot)))
            - QUEUED_W'(burst_pop[PLANE_UV] && (burst_slot[PLANE_UV] == 1'(slot)));
        slot_outstanding[slot] <= slot_outstanding[slot]
            + OUTSTANDING_W'(b_order_push && !grant[SOURCE_RECORD] && (issue_slot == 1'(slot)))
            - OUTSTANDING_W'(response && !response_record && (response_slot == 1'(slot)));
      end

      // Record the outcome of each response
      if (response && !response_record && response_error) begin
        aborted[response_slot]    <= 1'b1;
        bus_failed[response_slot] <= 1'b1;
      end
      if (timeout && !b_order_empty) begin
        timed_out[b_order_rdata[0]] <= 1'b1;
      end
      if (grant[SOURCE_RECORD]) begin
        record_issued[record_ptr] <= 1'b1;
      end
      if (record_done) begin
        used[response_slot] <= 1'b0;
        record_ptr          <= !record_ptr;
      end
    end
  end

  // Status word of the record
  logic [31:0] record_status;
  logic [FAULT_W-1:0] record_faults;

  assign record_faults = fault_flags[record_ptr];

  always_comb begin
    record_status = '0;
    record_status[0] = aborted[record_ptr] || status_word[record_ptr][0];
    record_status[1] = bus_failed[record_ptr];
    record_status[2] = record_faults[FLT_MALFORMED];
    record_status[3] = record_faults[FLT_EB_OVERFLOW] || record_faults[FLT_ECC_DATA]
        || record_faults[FLT_ECC_CONFIG] || record_faults[FLT_PROGRESS]
        || record_faults[FLT_COUNTER];
  end

  // Latch descriptors, CRCs, status and the record word
  always_ff @(posedge clk) begin
    if (desc_take) begin
      slot_cfg[alloc_ptr] <= taken_cfg;
    end
    if (y_end) begin
      crc_y[input_ptr] <= y_crc;
    end
    if (uv_end) begin
      crc_uv[input_ptr] <= uv_crc;
    end
    for (int slot = 0; slot < DMA_SLOTS; slot++) begin
      if (desc.status_valid && used[slot] && !status_seen[slot]
          && (slot_cfg[slot].tag == desc.status_tag)) begin
        corrected_count[slot] <= desc.status_corrected;
        fault_flags[slot]     <= desc.status_faults;
        status_word[slot]     <= {31'b0, desc.status_aborted};
      end
    end
    if (grant[SOURCE_RECORD]) begin
      status_word[record_ptr] <= record_status;
      fault_flags[record_ptr] <= fault_flags[record_ptr]
          | (FAULT_W'(bus_failed[record_ptr]) << FLT_BUS_ERROR)
          | (FAULT_W'(timed_out[record_ptr]) << FLT_BUS_TIMEOUT);
    end
  end

  // Done and bus error reports
  always_ff @(posedge clk) begin
    if (rst) begin
      desc.done      <= 1'b0;
      desc.bus_error <= 1'b0;
    end else begin
      desc.done      <= record_done;
      desc.bus_error <= response && response_error;
    end
  end

  always_ff @(posedge clk) begin
    if (record_done) begin
      desc.done_tag     <= slot_cfg[response_slot].tag;
      desc.done_aborted <= status_word[response_slot][0];
    end
    if (response && response_error) begin
      desc.error_tag <= slot_cfg[response_slot].tag;
    end
  end

  // Faults and corrected counts
  logic [CORR_W-1:0] fixed_total;
  logic              data_broken;
  logic              bus_fault;
  logic              timeout_fault;

  always_comb begin
    fixed_total = CORR_W'(plane_fixed[PLANE_Y]) + CORR_W'(plane_fixed[PLANE_UV])
        + CORR_W'(w_order_fixed) + CORR_W'(b_order_fixed);
    data_broken = |plane_broken || w_order_broken || b_order_broken;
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
  end

  // Idle
  logic idle;

  assign idle = (used == '0) && (data_empty == '1) && (burst_valid == '0) && (outstanding == '0)
      && w_order_empty && !burst_active && !m_axi_awvalid && !m_axi_wvalid;
  assign desc.idle = idle;
  assign frame.idle = idle;

  logic unused_flush;
  assign unused_flush       = frame.flush;

  // Statistics port tied off
  assign stats.rd_en        = 1'b0;
  assign stats.rd_addr      = '0;
  assign stats.release_bank = 1'b0;

  logic unused_stats;
  assign unused_stats = stats.bank_valid ^ stats.bank ^ (^stats.rd_data) ^ cfg.stats_enable
      ^ (^cfg.stats_base);

  logic unused_bits;
  assign unused_bits = ^{m_axi_bid, m_axi_bresp[0], geom.bayer, input_cfg, data_push, data_count,
                         w_order_count, b_order_full, b_order_count, record_faults};

  // Injection not wired yet
  assign inj_done = 1'b0;

endmodule
