// DMA frame slots

module klt_dma_slots
  import klt_pkg::*;
  import klt_dma_pkg::*;
#(
    parameter int unsigned BURST_DEPTH = DMA_BURST_DEPTH
) (
    input  logic                           clk,
    input  logic                           rst,
    input  geom_cfg_t                      geom,
    input  dma_cfg_t                       cfg,
           klt_desc_if.dma                 desc,
    input  logic                           y_end,
    input  logic                           uv_end,
    input  logic           [   PLANES-1:0] burst_push,
    input  logic           [   PLANES-1:0] burst_push_slot,
    input  logic           [   PLANES-1:0] burst_pop,
    input  logic           [   PLANES-1:0] burst_slot,
    input  logic                           issue,
    input  logic                           issue_discard,
    input  logic                           issue_slot,
    input  logic                           record_grant,
    input  logic                           record_end,
    input  logic                           record_end_slot,
    input  logic                           hold,
    input  logic                           response,
    input  logic                           response_error,
    input  logic           [ SOURCE_W-1:0] response_source,
    input  logic                           response_slot,
    input  logic                           timeout,
    input  logic                           timeout_slot,
    input  logic                           stats_busy,
    input  logic           [DMA_SLOTS-1:0] broken,
    input  logic                           stats_finished,
    input  logic                           stats_complete,
    output slot_cfg_t      [DMA_SLOTS-1:0] slot_cfg,
    output slot_cfg_t                      input_cfg,
    output logic           [DMA_SLOTS-1:0] used,
    output logic           [DMA_SLOTS-1:0] aborted,
    output logic           [DMA_SLOTS-1:0] bus_failed,
    output logic           [DMA_SLOTS-1:0] timed_out,
    output logic           [DMA_SLOTS-1:0] record_sent,
    output logic           [DMA_SLOTS-1:0] stats_written,
    output logic           [DMA_SLOTS-1:0] stats_failed,
    output logic           [DMA_SLOTS-1:0] status_take,
    output logic           [DMA_SLOTS-1:0] slot_open,
    output logic                           input_ptr,
    output logic                           record_ptr,
    output logic           [   PLANES-1:0] plane_active,
    output logic           [   PLANES-1:0] plane_abort,
    output logic                           stats_start,
    output logic                           stats_skip,
    output logic                           record_ready
);

  localparam int unsigned QUEUED_W = $clog2(2 * BURST_DEPTH + 1);

  // Slot pointers toggle, so there are exactly two slots
  if (DMA_SLOTS != 2) begin : g_slots_error
    $error("klt_dma_slots: the slot pointers are one bit wide, DMA_SLOTS must be 2");
  end

  logic [DMA_SLOTS-1:0]                    y_done;
  logic [DMA_SLOTS-1:0]                    uv_done;
  logic [DMA_SLOTS-1:0]                    abort_sent;
  logic [DMA_SLOTS-1:0]                    status_seen;
  logic [DMA_SLOTS-1:0]                    stats_done;
  logic [DMA_SLOTS-1:0]                    record_issued;
  logic [DMA_SLOTS-1:0][OUTSTANDING_W-1:0] slot_outstanding;
  logic [DMA_SLOTS-1:0][     QUEUED_W-1:0] slot_queued;
  logic                                    alloc_ptr;

  // Accept nothing in reset
  logic                                    running;

  always_ff @(posedge clk) begin
    if (rst) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Descriptor intake
  logic desc_take;

  assign desc.desc_ready = running && !used[alloc_ptr] && !hold;
  assign desc_take = desc.desc_valid && desc.desc_ready;

  always_comb begin
    for (int slot = 0; slot < DMA_SLOTS; slot++) begin
      slot_open[slot] = desc_take && (alloc_ptr == 1'(slot));
    end
  end

  // Hold a status whose frame has no slot yet while a descriptor waits, as
  // an aborted frame can end before the DMA has room for its descriptor. Any
  // other status without a slot is taken and dropped.
  logic status_owned;

  always_comb begin
    status_owned = 1'b0;
    for (int slot = 0; slot < DMA_SLOTS; slot++) begin
      status_take[slot] = desc.status_valid && used[slot] && !status_seen[slot]
          && (slot_cfg[slot].tag == desc.status_tag);
      if (used[slot] && !status_seen[slot] && (slot_cfg[slot].tag == desc.status_tag)) begin
        status_owned = 1'b1;
      end
    end
  end

  assign desc.status_ready = running && (status_owned || !desc.desc_valid);

  // Input frame
  logic input_active;
  logic input_complete;
  logic abort_input;

  assign input_complete = used[input_ptr] && y_done[input_ptr] && uv_done[input_ptr];
  assign input_active = used[input_ptr] && !abort_sent[input_ptr];
  assign abort_input = used[input_ptr] && aborted[input_ptr] && !abort_sent[input_ptr]
      && !(y_done[input_ptr] && uv_done[input_ptr]);

  assign plane_active[SOURCE_Y] = input_active && !y_done[input_ptr];
  assign plane_active[SOURCE_UV] = input_active && !uv_done[input_ptr];
  assign plane_abort[SOURCE_Y] = abort_input && !y_done[input_ptr];
  assign plane_abort[SOURCE_UV] = abort_input && !uv_done[input_ptr];

  // Hold the input slot's settings in flops, so the slot select stays out of the plane paths
  slot_cfg_t taken_cfg;
  logic      input_next;
  logic      second_test;
  logic      second_set;

  assign second_test = desc.desc_test_second;

  // Write the second base set in odd frames while alternating
  assign second_set  = cfg.alternate && desc.desc_frame[0];

  always_comb begin
    taken_cfg.tag              = desc.desc_tag;
    taken_cfg.frame_count      = desc.desc_frame;
    taken_cfg.test             = desc.desc_test;
    taken_cfg.y_base           = second_set ? cfg.y_base2 : cfg.y_base;
    taken_cfg.uv_base          = second_set ? cfg.uv_base2 : cfg.uv_base;
    taken_cfg.y_stride         = cfg.y_stride;
    taken_cfg.uv_stride        = cfg.uv_stride;
    taken_cfg.stats_base       = cfg.stats_base;
    taken_cfg.meta_base        = cfg.meta_base;
    taken_cfg.format           = cfg.format;
    taken_cfg.stats_enable     = cfg.stats_enable;
    taken_cfg.expect_crc_y     = second_test ? cfg.expect2_crc_y : cfg.expect_crc_y;
    taken_cfg.expect_crc_uv    = second_test ? cfg.expect2_crc_uv : cfg.expect_crc_uv;
    taken_cfg.expect_crc_stats = second_test ? cfg.expect2_crc_stats : cfg.expect_crc_stats;
    taken_cfg.width            = geom.width;
    taken_cfg.height           = geom.height;
    taken_cfg.exposures        = cfg.exposures;
  end

  assign input_next = input_complete ? !input_ptr : input_ptr;

  always_ff @(posedge clk) begin
    if (desc_take) begin
      slot_cfg[alloc_ptr] <= taken_cfg;
    end
    if (desc_take && (alloc_ptr == input_next)) begin
      input_cfg <= taken_cfg;
    end else begin
      input_cfg <= slot_cfg[input_next];
    end
  end

  // Statistics phase of the record frame
  // A bank that is not read is released when it is presented, and the record
  // does not wait for that. An abort during the readout ends it through stop.
  logic stats_phase;

  assign stats_phase = used[record_ptr] && y_done[record_ptr] && uv_done[record_ptr]
      && status_seen[record_ptr] && !stats_done[record_ptr] && (slot_queued[record_ptr] == '0);
  assign stats_start = stats_phase && slot_cfg[record_ptr].stats_enable && !aborted[record_ptr];
  assign stats_skip = stats_phase && !stats_start && !stats_busy;

  // Record readiness
  assign record_ready = used[record_ptr] && y_done[record_ptr] && uv_done[record_ptr]
      && status_seen[record_ptr] && stats_done[record_ptr] && !record_issued[record_ptr]
      && (slot_outstanding[record_ptr] == '0) && (slot_queued[record_ptr] == '0);

  // Slot bookkeeping
  logic record_done;
  logic data_response;

  assign record_done   = response && (response_source == SOURCE_W'(SOURCE_RECORD));
  assign data_response = response && (response_source != SOURCE_W'(SOURCE_RECORD));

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
      stats_done       <= '0;
      stats_written    <= '0;
      stats_failed     <= '0;
      record_issued    <= '0;
      record_sent      <= '0;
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
        stats_done[alloc_ptr]    <= 1'b0;
        stats_written[alloc_ptr] <= 1'b0;
        stats_failed[alloc_ptr]  <= 1'b0;
        record_issued[alloc_ptr] <= 1'b0;
        record_sent[alloc_ptr]   <= 1'b0;
        alloc_ptr                <= !alloc_ptr;
      end

      // Mark aborts by tag; an aborted status means no statistics bank
      for (int slot = 0; slot < DMA_SLOTS; slot++) begin
        if (desc.abort && used[slot] && (slot_cfg[slot].tag == desc.abort_tag)) begin
          aborted[slot] <= 1'b1;
        end
        if (status_take[slot]) begin
          status_seen[slot] <= 1'b1;
          if (desc.status_aborted) begin
            aborted[slot]    <= 1'b1;
            stats_done[slot] <= 1'b1;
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
            + QUEUED_W'(burst_push[SOURCE_Y] && (burst_push_slot[SOURCE_Y] == 1'(slot)))
            + QUEUED_W'(burst_push[SOURCE_UV] && (burst_push_slot[SOURCE_UV] == 1'(slot)))
            - QUEUED_W'(burst_pop[SOURCE_Y] && (burst_slot[SOURCE_Y] == 1'(slot)))
            - QUEUED_W'(burst_pop[SOURCE_UV] && (burst_slot[SOURCE_UV] == 1'(slot)));
        slot_outstanding[slot] <= slot_outstanding[slot]
            + OUTSTANDING_W'(issue && !issue_discard && !record_grant && (issue_slot == 1'(slot)))
            - OUTSTANDING_W'(data_response && (response_slot == 1'(slot)));
      end

      // Abort the frame of a word with a double-bit error. The frame may have
      // left the pixel units, where the recovery that follows would miss it.
      for (int slot = 0; slot < DMA_SLOTS; slot++) begin
        if (broken[slot] && used[slot]) begin
          aborted[slot] <= 1'b1;
        end
      end

      // Close the statistics phase
      if (stats_skip) begin
        stats_done[record_ptr] <= 1'b1;
      end
      if (stats_finished) begin
        stats_done[record_ptr]    <= 1'b1;
        stats_written[record_ptr] <= stats_complete;
      end

      // Record the outcome of each response
      if (data_response && response_error) begin
        aborted[response_slot]    <= 1'b1;
        bus_failed[response_slot] <= 1'b1;
        if (response_source == SOURCE_W'(SOURCE_STATS)) begin
          stats_failed[response_slot] <= 1'b1;
        end
      end
      if (timeout) begin
        timed_out[timeout_slot] <= 1'b1;
      end
      if (record_grant) begin
        record_issued[record_ptr] <= 1'b1;
      end
      if (record_end) begin
        record_sent[record_end_slot] <= 1'b1;
      end
      if (record_done) begin
        used[response_slot] <= 1'b0;
        record_ptr          <= !record_ptr;
      end
    end
  end

  logic unused_bits;
  assign unused_bits = ^{geom.bayer, cfg.resp_limit};

endmodule
