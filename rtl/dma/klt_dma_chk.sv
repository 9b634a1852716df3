// DMA checker

module klt_dma_chk
  import klt_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH  = DMA_FIFO_DEPTH,
    parameter int unsigned BURST_DEPTH = DMA_BURST_DEPTH,
    parameter int unsigned STATS_DEPTH = 32
) (
    input logic                                                            clk,
    input logic                                                            rst,
    input logic     [  AXI_ADDR_W-1:0]                                     awaddr,
    input logic     [             7:0]                                     awlen,
    input logic                                                            awvalid,
    input logic                                                            awready,
    input logic     [  AXI_DATA_W-1:0]                                     wdata,
    input logic                                                            wlast,
    input logic                                                            wvalid,
    input logic                                                            wready,
    input logic                                                            bvalid,
    input logic                                                            bready,
    input logic                                                            idle,
    input logic                                                            y_valid,
    input logic                                                            y_ready,
    input logic                                                            y_sof,
    input logic     [             1:0][           YUV_W-1:0]               y_data,
    input logic                                                            uv_valid,
    input logic                                                            uv_ready,
    input logic                                                            uv_sof,
    input logic     [             1:0][           YUV_W-1:0]               uv_data,
    input logic                                                            abort,
    input logic                                                            bank_valid,
    input logic                                                            release_bank,
    input logic                                                            rd_en,
    input logic     [STATS_ADDR_W-1:0]                                     rd_addr,
    input logic                                                            issue,
    input logic     [             1:0]                                     issue_source,
    input logic     [             3:0]                                     issue_len,
    input logic     [             2:0]                                     word_push,
    input logic     [             2:0]                                     data_pop,
    input logic     [             2:0][DMA_FIFO_COUNT_W-1:0]               data_count,
    input logic                                                            stats_clear,
    input logic                                                            beat_send,
    input logic                                                            beat_drop,
    input logic     [             1:0]                                     burst_source,
    input logic                                                            burst_aborted,
    input logic     [             2:0]                                     purge,
    input logic     [             4:0]                                     outstanding,
    input logic                                                            order_full,
    input logic     [             1:0]                                     burst_queue_full,
    input logic     [             1:0]                                     burst_close,
    input logic     [             1:0]                                     close_row,
    input logic     [             1:0][                 4:0]               close_count,
    input logic                                                            record_written,
    input format_e                                                         record_format,
    input logic                                                            entry_broken,
    input logic     [             1:0]                                     held_open,
    input logic                                                            take,
    input logic                                                            take_odd,
    input logic                                                            alternate,
    input logic     [             1:0]                                     slot_open,
    input logic     [             1:0]                                     used,
    input logic     [             1:0][        HEIGHT_W-1:0]               slot_height,
    input logic     [             1:0][        HEIGHT_W-1:0]               rows_ok,
    input logic     [             1:0][                 1:0][HEIGHT_W-1:0] slot_rows,
    input logic     [             1:0][                 1:0]               slot_stopped,
    input logic                                                            answer,
    input logic                                                            answer_error,
    input logic                                                            answer_slot,
    input logic                                                            answer_plane,
    input inj_req_t                                                        inj,
    input logic                                                            inj_done
);

  localparam int unsigned PAGE_BEATS = 256;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned DATA_SOURCES = 3;

  // The producer holds a beat until it is taken. The flush that comes with an
  // abort may withdraw it in the next cycle.
  a_y_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && y_valid && !y_ready && !abort |=> y_valid && $stable(
      y_sof
  ) && $stable(
      y_data
  ))
  else $error("Y input changed before ready");

  a_uv_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && uv_valid && !uv_ready && !abort |=> uv_valid && $stable(
      uv_sof
  ) && $stable(
      uv_data
  ))
  else $error("UV input changed before ready");

  // Read a bank only while it is presented, word by word
  a_read_bank :
  assert property (@(posedge clk) disable iff (rst) rd_en |-> bank_valid)
  else $error("statistics read without a bank");

  a_read_range :
  assert property (@(posedge clk) disable iff (rst) rd_en |-> rd_addr < STATS_ADDR_W'(STATS_WORDS))
  else $error("statistics read at word %0d", rd_addr);

  a_release_bank :
  assert property (@(posedge clk) disable iff (rst) release_bank |-> bank_valid && !rd_en)
  else $error("statistics bank released while absent or being read");

  // No burst over 16 beats or across a 4 KB page
  a_burst_length :
  assert property (@(posedge clk) disable iff (rst) awvalid |-> awlen < 8'(DMA_MAX_BEATS))
  else $error("burst of %0d beats", awlen + 1);

  a_page :
  assert property (@(posedge clk) disable iff (rst)
      awvalid |-> (32'(awaddr[11:4]) + 32'(awlen)) < PAGE_BEATS)
  else $error("burst at %h of %0d beats crosses 4 KB", awaddr, awlen + 1);

  a_aligned :
  assert property (@(posedge clk) disable iff (rst) awvalid |-> awaddr[3:0] == '0)
  else $error("unaligned burst address %h", awaddr);

  // Hold address and data until taken
  a_aw_stable :
  assert property (@(posedge clk) disable iff (rst) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awlen
  ))
  else $error("AW changed before AWREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (rst) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wlast
  ))
  else $error("W changed before WREADY");

  // Count bursts in flight
  logic [COUNT_W-1:0] in_flight;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + COUNT_W'(awvalid && awready) - COUNT_W'(bvalid && bready);
    end
  end

  a_outstanding :
  assert property (@(posedge clk) disable iff (rst) in_flight <= DMA_MAX_OUTSTANDING)
  else $error("%0d bursts outstanding", in_flight);

  // WLAST closes each burst after AWLEN + 1 beats, in AW order
  int unsigned address_lengths[$];
  int unsigned data_lengths   [$];
  int unsigned beat_index;
  logic        wlast_wrong;

  always_ff @(posedge clk) begin
    if (rst) begin
      address_lengths.delete();
      data_lengths.delete();
      beat_index  <= 0;
      wlast_wrong <= 1'b0;
    end else begin
      wlast_wrong <= 1'b0;
      if (awvalid && awready) begin
        address_lengths.push_back(int'(awlen));
      end
      if (wvalid && wready) begin
        if (wlast) begin
          data_lengths.push_back(beat_index);
          beat_index <= 0;
        end else begin
          beat_index <= beat_index + 1;
        end
      end
      if (address_lengths.size() != 0 && data_lengths.size() != 0) begin
        if (address_lengths[0] != data_lengths[0]) begin
          wlast_wrong <= 1'b1;
        end
        void'(address_lengths.pop_front());
        void'(data_lengths.pop_front());
      end else if (address_lengths.size() != 0 && (wvalid && wready && !wlast)
                   && beat_index >= address_lengths[0]) begin
        wlast_wrong <= 1'b1;
      end
    end
  end

  a_wlast :
  assert property (@(posedge clk) disable iff (rst) !wlast_wrong)
  else $error("WLAST out of place");

  // Issue a burst only when its words are queued. A purge starts once no
  // burst is left, and clears what a passed-over entry left owed.
  logic [DATA_SOURCES-1:0][COUNT_W-1:0] owed;

  always_ff @(posedge clk) begin
    if (rst) begin
      owed <= '0;
    end else begin
      for (int source = 0; source < DATA_SOURCES; source++) begin
        if (purge[source]) begin
          owed[source] <= '0;
        end else begin
          owed[source] <= owed[source]
              + ((issue && issue_source == 2'(source)) ? COUNT_W'(issue_len) + 1 : '0)
              - COUNT_W'(data_pop[source]);
        end
      end
    end
  end

  for (genvar source = 0; source < DATA_SOURCES; source++) begin : g_source
    a_data_queued :
    assert property (@(posedge clk) disable iff (rst) owed[source] <= COUNT_W'(data_count[source]))
    else $error("source %0d: burst granted before its %0d words were queued", source, owed[source]);
  end

  // Beat conservation between each FIFO input and W; the statistics FIFO
  // loses its unsent words only when a stopped block is cleared
  logic [DATA_SOURCES-1:0][COUNT_W-1:0] pushed;
  logic [DATA_SOURCES-1:0][COUNT_W-1:0] sent;
  logic [DATA_SOURCES-1:0][COUNT_W-1:0] dropped;
  logic [     COUNT_W-1:0]              loaded;
  logic [     COUNT_W-1:0]              accepted;

  always_ff @(posedge clk) begin
    if (rst) begin
      pushed   <= '0;
      sent     <= '0;
      dropped  <= '0;
      loaded   <= '0;
      accepted <= '0;
    end else begin
      for (int source = 0; source < DATA_SOURCES; source++) begin
        pushed[source] <= pushed[source] + COUNT_W'(word_push[source]);
        sent[source] <= sent[source] + COUNT_W'(beat_send && burst_source == 2'(source));
        dropped[source] <= dropped[source] + COUNT_W'(beat_drop && burst_source == 2'(source));
      end
      for (int source = 0; source < DATA_SOURCES; source++) begin
        if (purge[source]) begin
          dropped[source] <= dropped[source] + 1'b1
              + COUNT_W'(beat_drop && burst_source == 2'(source));
        end
      end
      if (stats_clear) begin
        dropped[2] <= dropped[2] + COUNT_W'(data_count[2]);
      end
      loaded   <= loaded + COUNT_W'(beat_send);
      accepted <= accepted + COUNT_W'(wvalid && wready);
    end
  end

  for (genvar source = 0; source < DATA_SOURCES; source++) begin : g_conserve
    a_conserve :
    assert property (@(posedge clk) disable iff (rst)
        pushed[source] == sent[source] + dropped[source] + COUNT_W'(data_count[source]))
    else
      $error(
          "source %0d: %0d words pushed, %0d sent, %0d dropped, %0d held",
          source,
          pushed[source],
          sent[source],
          dropped[source],
          data_count[source]
      );
  end

  a_w_once :
  assert property (@(posedge clk) disable iff (rst) loaded == accepted + COUNT_W'(wvalid))
  else $error("W beats loaded %0d, accepted %0d", loaded, accepted);

  // Only words of aborted frames are dropped
  a_drop_aborted :
  assert property (@(posedge clk) disable iff (rst) beat_drop |-> burst_aborted)
  else $error("words of a live frame dropped");

  // Nothing moves while idle, and every response has been collected
  a_idle :
  assert property (@(posedge clk) disable iff (rst) idle |-> !awvalid && !wvalid)
  else $error("bus active while idle");

  a_idle_answered :
  assert property (@(posedge clk) disable iff (rst) idle |-> in_flight == '0)
  else $error("idle with %0d bursts unanswered", in_flight);

  // Words leave without a burst only while the DMA drains
  a_purge_quiet :
  assert property (@(posedge clk) disable iff (rst) (purge != '0) |-> !beat_send && !beat_drop)
  else $error("words purged beside a burst");

  // Formats, burst cuts and the outstanding limit
  logic [1:0] close_full;

  assign close_full = {close_count[1] == 5'(DMA_MAX_BEATS), close_count[0] == 5'(DMA_MAX_BEATS)};

  c_nv12_written :
  cover property (@(posedge clk) disable iff (rst) record_written && record_format == FMT_NV12);
  c_p010_written :
  cover property (@(posedge clk) disable iff (rst) record_written && record_format == FMT_P010);
  c_page_cut :
  cover property (@(posedge clk) disable iff (rst) (burst_close & ~close_row & ~close_full) != '0);
  c_row_cut :
  cover property (@(posedge clk) disable iff (rst) (burst_close & close_row & ~close_full) != '0);
  c_outstanding_full :
  cover property (@(posedge clk) disable iff (rst) outstanding == 5'(DMA_MAX_OUTSTANDING));

  // Full FIFOs and queues
  c_y_fifo_full :
  cover property (@(posedge clk) disable iff (rst) data_count[0] == DMA_FIFO_COUNT_W'(FIFO_DEPTH));
  c_uv_fifo_full :
  cover property (@(posedge clk) disable iff (rst) data_count[1] == DMA_FIFO_COUNT_W'(FIFO_DEPTH));
  c_stats_fifo_full :
  cover property (@(posedge clk) disable iff (rst) data_count[2] == DMA_FIFO_COUNT_W'(STATS_DEPTH));
  c_y_burst_full :
  cover property (@(posedge clk) disable iff (rst) burst_queue_full[0]);
  c_uv_burst_full :
  cover property (@(posedge clk) disable iff (rst) burst_queue_full[1]);
  c_w_order_full :
  cover property (@(posedge clk) disable iff (rst) order_full);

  // Single and double flips of every DMA injection target
  logic single_applied;
  logic double_applied;

  assign single_applied = inj_done && !inj.double_flip;
  assign double_applied = inj_done && inj.double_flip;

  c_y_fifo_single :
  cover property (@(posedge clk) disable iff (rst) single_applied && inj.target == INJ_DMA_Y_FIFO);
  c_y_fifo_double :
  cover property (@(posedge clk) disable iff (rst) double_applied && inj.target == INJ_DMA_Y_FIFO);
  c_uv_fifo_single :
  cover property (@(posedge clk) disable iff (rst) single_applied && inj.target == INJ_DMA_UV_FIFO);
  c_uv_fifo_double :
  cover property (@(posedge clk) disable iff (rst) double_applied && inj.target == INJ_DMA_UV_FIFO);
  c_stats_fifo_single :
  cover property (@(posedge clk) disable iff (rst) single_applied && inj.target == INJ_DMA_STATS);
  c_stats_fifo_double :
  cover property (@(posedge clk) disable iff (rst) double_applied && inj.target == INJ_DMA_STATS);
  c_y_burst_single :
  cover property (@(posedge clk) disable iff (rst) single_applied && inj.target == INJ_DMA_Y_BURST);
  c_y_burst_double :
  cover property (@(posedge clk) disable iff (rst) double_applied && inj.target == INJ_DMA_Y_BURST);
  c_uv_burst_single :
  cover property (@(posedge clk) disable iff (rst)
      single_applied && inj.target == INJ_DMA_UV_BURST);
  c_uv_burst_double :
  cover property (@(posedge clk) disable iff (rst)
      double_applied && inj.target == INJ_DMA_UV_BURST);
  c_w_order_single :
  cover property (@(posedge clk) disable iff (rst) single_applied && inj.target == INJ_DMA_W_ORDER);
  c_w_order_double :
  cover property (@(posedge clk) disable iff (rst) double_applied && inj.target == INJ_DMA_W_ORDER);
  c_b_order_single :
  cover property (@(posedge clk) disable iff (rst) single_applied && inj.target == INJ_DMA_B_ORDER);
  c_b_order_double :
  cover property (@(posedge clk) disable iff (rst) double_applied && inj.target == INJ_DMA_B_ORDER);
  c_ledger_single :
  cover property (@(posedge clk) disable iff (rst) single_applied && inj.target == INJ_DMA_LEDGER);
  c_ledger_double :
  cover property (@(posedge clk) disable iff (rst) double_applied && inj.target == INJ_DMA_LEDGER);

  // A failed queue entry aborts both held frames
  c_abort_both :
  cover property (@(posedge clk) disable iff (rst) entry_broken && held_open == 2'b11);

  // Answered rows of the reference frame only grow between descriptor takes
  for (genvar plane = 0; plane < 2; plane++) begin : g_rows_shown
    a_rows_grow :
    assert property (@(posedge clk) disable iff (rst) slot_open == '0 |-> rows_ok[plane] >= $past(
        rows_ok[plane]
    ))
    else
      $error(
          "plane %0d: answered rows fell from %0d to %0d",
          plane,
          $past(
              rows_ok[plane]
          ),
          rows_ok[plane]
      );
  end

  // Never past the plane's rows, and nothing counted from an error response on
  logic [1:0][1:0] error_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      error_seen <= '0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        for (int plane = 0; plane < 2; plane++) begin
          if (slot_open[slot]) begin
            error_seen[slot][plane] <= 1'b0;
          end else if (answer && answer_error && answer_slot == 1'(slot)
                       && answer_plane == 1'(plane)) begin
            error_seen[slot][plane] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_rows_slot
    for (genvar plane = 0; plane < 2; plane++) begin : g_plane
      logic [HEIGHT_W-1:0] plane_rows;
      logic                error_answer;

      assign plane_rows = (plane == 0) ? slot_height[slot] : slot_height[slot] >> 1;
      assign error_answer = answer && answer_error && answer_slot == 1'(slot)
          && answer_plane == 1'(plane);

      a_rows_bound :
      assert property (@(posedge clk) disable iff (rst) used[slot] |-> slot_rows[slot][plane] <= plane_rows)
      else
        $error(
            "slot %0d plane %0d: %0d rows answered of %0d",
            slot,
            plane,
            slot_rows[slot][plane],
            plane_rows
        );

      a_rows_error :
      assert property (@(posedge clk) disable iff (rst)
          (error_answer || error_seen[slot][plane]) && !slot_open[slot]
          |=> slot_rows[slot][plane] == $past(
          slot_rows[slot][plane]
      ))
      else $error("slot %0d plane %0d: a row counted after an error response", slot, plane);

      c_rows_held :
      cover property (@(posedge clk) disable iff (rst)
          error_answer && !slot_stopped[slot][plane] && slot_rows[slot][plane] < plane_rows);
    end
  end

  // Alternation into each base set
  c_alternate_set0 :
  cover property (@(posedge clk) disable iff (rst) take && alternate && !take_odd);
  c_alternate_set1 :
  cover property (@(posedge clk) disable iff (rst) take && alternate && take_odd);

endmodule
