// Reference fetch order and beat harness

// Check both property groups unless a task picks one or only covers
`ifndef REACH
`ifndef CHECK_ORDER
`ifndef CHECK_BEATS
`define CHECK_ORDER
`define CHECK_BEATS
`endif
`endif
`endif

module klt_tnr_fetch_formal
  import klt_pkg::*;
(
    input logic                clk,
    input logic                rst_in,
    input logic                start,
    input logic                use_ref,
    input logic                flush,
    input logic [HEIGHT_W-1:0] y_ok_start,
    input logic [HEIGHT_W-1:0] uv_ok_start,
    input logic                y_ok_step,
    input logic                uv_ok_step,
    input logic                arready,
    input logic                rvalid,
    input logic                rlast,
    input logic [         1:0] rresp,
    input logic                y_ready,
    input logic                uv_ready
);

  localparam int unsigned FIFO_DEPTH = 16;
`ifdef LEDGER_8
  localparam int unsigned LEDGER = 8;
  localparam int unsigned PTR_W = 3;
  localparam int unsigned HELD_W = 4;
`else
  localparam int unsigned LEDGER = 4;
  localparam int unsigned PTR_W = 2;
  localparam int unsigned HELD_W = 3;
`endif
  localparam int unsigned WORD_ADDR_W = AXI_ADDR_W - 4;
  localparam int unsigned ROW_BEATS_W = 9;
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned RUN_W = 17;
  localparam int unsigned BASE_W = 14;

  logic rst = 1'b1;

  always_ff @(posedge clk) rst <= rst_in;

  // Free constants: 64-pixel lines, even heights of 2 to 16, free format,
  // bases below 16 KB, strides of a row to a row plus 240 bytes, limits of
  // 0 to 7. Narrow bases keep the address adders small for the solver and
  // still cross 4 KB pages anywhere in a row.
  logic    [BASE_W-1:0] y_base_free;
  logic    [BASE_W-1:0] uv_base_free;
  logic    [       3:0] y_pad;
  logic    [       3:0] uv_pad;
  logic    [       2:0] height_half;
  logic    [       2:0] limit;
  format_e              format;

  always_ff @(posedge clk) begin
    y_base_free  <= y_base_free;
    uv_base_free <= uv_base_free;
    y_pad        <= y_pad;
    uv_pad       <= uv_pad;
    height_half  <= height_half;
    limit        <= limit;
    format       <= format;
  end

  geom_cfg_t        geom;
  logic      [15:0] row_bytes;
  logic      [15:0] y_stride;
  logic      [15:0] uv_stride;
  logic      [15:0] resp_limit;

  assign geom.width = WIDTH_W'(64);
  assign geom.height = HEIGHT_W'(2 * (32'(height_half) + 1));
  assign geom.bayer = BAYER_RGGB;
  assign row_bytes = (format == FMT_P010) ? 16'd128 : 16'd64;
  assign y_stride = row_bytes + {8'b0, y_pad, 4'b0};
  assign uv_stride = row_bytes + {8'b0, uv_pad, 4'b0};
  assign resp_limit = 16'(limit);

  // Answered rows only grow while a frame runs. They take a new frame's
  // start value in the cycle after its start.
  klt_tnr_if link ();
  logic [HEIGHT_W-1:0] y_rows_ok;
  logic [HEIGHT_W-1:0] uv_rows_ok;
  logic [HEIGHT_W-1:0] y_rows_before;
  logic [HEIGHT_W-1:0] uv_rows_before;

  always_ff @(posedge clk) begin
    y_rows_before  <= rst ? '0 : y_rows_ok;
    uv_rows_before <= rst ? '0 : uv_rows_ok;
    if (start) begin
      y_rows_ok  <= y_ok_start;
      uv_rows_ok <= uv_ok_start;
    end else begin
      y_rows_ok  <= y_rows_ok + HEIGHT_W'(y_ok_step && y_rows_ok != '1);
      uv_rows_ok <= uv_rows_ok + HEIGHT_W'(uv_ok_step && uv_rows_ok != '1);
    end
  end

  assign link.start = start;
  assign link.use_ref = use_ref;
  assign link.y_base = AXI_ADDR_W'({y_base_free[BASE_W-1:4], 4'b0});
  assign link.uv_base = AXI_ADDR_W'({uv_base_free[BASE_W-1:4], 4'b0});
  assign link.crc_y = '0;
  assign link.crc_uv = '0;
  assign link.y_rows_ok = y_rows_ok;
  assign link.uv_rows_ok = uv_rows_ok;

  klt_pix_if #(.LANE_W(YUV_W)) y_ref ();
  klt_pix_if #(.LANE_W(YUV_W)) uv_ref ();
  klt_fault_if fault ();

  assign y_ref.ready  = y_ready;
  assign uv_ref.ready = uv_ready;

  logic                  busy;
  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [           7:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic [           3:0] arcache;
  logic [           2:0] arprot;
  logic                  arvalid;
  logic                  rready;
  logic                  inj_done;

  klt_tnr_fetch #(
      .FIFO_DEPTH     (FIFO_DEPTH),
      .MAX_OUTSTANDING(LEDGER)
  ) u_fetch (
      .clk          (clk),
      .rst          (rst),
      .geom         (geom),
      .format       (format),
      .y_stride     (y_stride),
      .uv_stride    (uv_stride),
      .resp_limit   (resp_limit),
      .flush        (flush),
      .link         (link),
      .busy         (busy),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    ('0),
      .m_axi_rdata  ('0),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .y_ref        (y_ref),
      .uv_ref       (uv_ref),
      .fault        (fault),
      .inj          ('0),
      .inj_done     (inj_done)
  );

  // Grants and FIFO pushes inside the engine
  logic [1:0] grant;
  logic [WORD_ADDR_W-1:0] issue_addr;
  logic [3:0] issue_len;
  logic issue_plane;
  logic issue;
  logic push;
  logic push_plane;
  logic [1:0][COUNT_W-1:0] fifo_count;
  logic design_quiet;
  logic design_timeout;
  logic design_order;
  logic design_bus_error;

  assign grant = u_fetch.grant;
  assign issue_addr = u_fetch.issue_addr;
  assign issue_len = u_fetch.issue_len;
  assign issue_plane = u_fetch.issue_plane;
  assign issue = |grant;
  assign push = u_fetch.push;
  assign push_plane = u_fetch.push_plane;
  assign fifo_count = u_fetch.fifo_count;
  assign design_quiet = u_fetch.quiet;
  assign design_timeout = u_fetch.timeout;
  assign design_order = u_fetch.order_fault;
  assign design_bus_error = u_fetch.bus_error;

  // Frame state as the specification gives it
  logic reading;
  logic first_due;
  logic load;
  logic drop_event;
  logic fault_event;
  logic error_event;
  logic stop_event;

  assign load = start && use_ref;
  assign stop_event = flush || start || error_event || fault_event;

  always_ff @(posedge clk) begin
    if (rst) begin
      reading   <= 1'b0;
      first_due <= 1'b0;
    end else if (start) begin
      reading   <= use_ref && !flush;
      first_due <= 1'b1;
    end else begin
      if (flush || error_event || fault_event) reading <= 1'b0;
      if (issue) first_due <= 1'b0;
    end
  end

  // Expected next burst of each plane: rows from the base one stride apart,
  // each row cut in address order at 16 beats, 4 KB pages and its end
  logic [1:0][WORD_ADDR_W-1:0] expect_addr;
  logic [1:0][WORD_ADDR_W-1:0] expect_next;
  logic [1:0][ROW_BEATS_W-1:0] offset;
  logic [1:0][HEIGHT_W-1:0] row;
  logic [1:0][HEIGHT_W-1:0] rows;
  logic [1:0][HEIGHT_W-1:0] rows_ok;
  logic [1:0][WORD_ADDR_W-1:0] base;
  logic [1:0][11:0] stride;
  logic [ROW_BEATS_W-1:0] row_beats;
  logic [ROW_BEATS_W:0] reach;
  logic [ROW_BEATS_W:0] row_left;
  logic [ROW_BEATS_W:0] page_left;
  logic [ROW_BEATS_W:0] longest;
  logic row_end;
  logic loaded;

  assign rows[0] = geom.height;
  assign rows[1] = geom.height >> 1;
  assign rows_ok[0] = y_rows_ok;
  assign rows_ok[1] = uv_rows_ok;
  assign base[0] = link.y_base[AXI_ADDR_W-1:4];
  assign base[1] = link.uv_base[AXI_ADDR_W-1:4];
  assign stride[0] = y_stride[15:4];
  assign stride[1] = uv_stride[15:4];
  assign row_beats = ROW_BEATS_W'(row_bytes[15:4]);
  assign reach = (ROW_BEATS_W + 1)'(offset[issue_plane]) + (ROW_BEATS_W + 1)'(issue_len) + 1'b1;
  assign row_end = (reach == (ROW_BEATS_W + 1)'(row_beats));
  assign row_left = (ROW_BEATS_W + 1)'(row_beats) - (ROW_BEATS_W + 1)'(offset[issue_plane]);
  assign page_left = (ROW_BEATS_W + 1)'(256) - (ROW_BEATS_W + 1)'(expect_addr[issue_plane][7:0]);
  assign longest = (row_left < page_left) ? ((row_left < 16) ? row_left : 16)
      : ((page_left < 16) ? page_left : 16);

  always_ff @(posedge clk) begin
    if (rst) begin
      loaded <= 1'b0;
    end else if (load) begin
      loaded <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int plane = 0; plane < 2; plane++) begin
      if (load) begin
        expect_addr[plane] <= base[plane];
        expect_next[plane] <= base[plane] + WORD_ADDR_W'(stride[plane]);
        offset[plane]      <= '0;
        row[plane]         <= '0;
      end else if (grant[plane]) begin
        if (row_end) begin
          expect_addr[plane] <= expect_next[plane];
          expect_next[plane] <= expect_next[plane] + WORD_ADDR_W'(stride[plane]);
          offset[plane]      <= '0;
          row[plane]         <= row[plane] + 1'b1;
        end else begin
          expect_addr[plane] <= expect_addr[plane] + WORD_ADDR_W'(issue_len) + 1'b1;
          offset[plane]      <= reach[ROW_BEATS_W-1:0];
        end
      end
    end
  end

  // The port as the engine sees it, one cycle late: R beats, the address
  // handshake and whether an address is presented
  logic beat;
  logic beat_last;
  logic beat_error;
  logic taken_late;
  logic shown_late;

  always_ff @(posedge clk) begin
    if (rst) begin
      beat       <= 1'b0;
      taken_late <= 1'b0;
      shown_late <= 1'b0;
    end else begin
      beat       <= rvalid;
      taken_late <= arvalid && arready;
      shown_late <= arvalid;
    end
    if (rvalid) begin
      beat_last  <= rlast;
      beat_error <= rresp[1];
    end
  end

  // Bursts granted and not yet answered, with the beats each still owes. The
  // newest may still wait for ARREADY, and a beat before any address was
  // taken is out of order.
  logic [LEDGER-1:0] entry_plane;
  logic [LEDGER-1:0][3:0] entry_len;
  logic [LEDGER-1:0] entry_live;
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [HELD_W-1:0] held;
  logic waiting;
  logic [HELD_W-1:0] taken;
  logic [3:0] beat_index;
  logic quiet;
  logic head_live;
  logic head_plane;
  logic head_last;
  logic expect_push;
  logic expect_order;
  logic answered;
  logic [RUN_W-1:0] wait_run;
  logic [RUN_W-1:0] low_run;
  logic expect_timeout;
  logic leave_quiet;

  assign taken = held - HELD_W'(waiting && !taken_late);
  assign head_live = entry_live[read_ptr];
  assign head_plane = entry_plane[read_ptr];
  assign head_last = (beat_index == entry_len[read_ptr]);
  assign expect_order = beat && !quiet && ((taken == '0) || (beat_last != head_last));
  assign answered = beat && !quiet && (taken != '0) && (beat_last == head_last);
  assign expect_push = answered && head_live && !beat_error;
  assign error_event = answered && head_live && beat_error;
  assign expect_timeout = !quiet && (taken != '0) && !beat && (wait_run >= RUN_W'(resp_limit));
  assign fault_event = expect_order || expect_timeout;
  assign drop_event = flush || start || error_event;
  assign leave_quiet = quiet && !beat && !shown_late && (low_run >= RUN_W'(resp_limit));

  always_ff @(posedge clk) begin
    if (rst || fault_event) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      held       <= '0;
      waiting    <= 1'b0;
      beat_index <= '0;
      entry_live <= '0;
    end else begin
      if (issue) begin
        entry_plane[write_ptr] <= issue_plane;
        entry_len[write_ptr]   <= issue_len;
        write_ptr              <= write_ptr + 1'b1;
      end
      if (issue) begin
        waiting <= 1'b1;
      end else if (taken_late) begin
        waiting <= 1'b0;
      end
      if (answered) begin
        beat_index <= head_last ? '0 : beat_index + 1'b1;
        if (head_last) read_ptr <= read_ptr + 1'b1;
      end
      held <= held + HELD_W'(issue) - HELD_W'(answered && head_last);
      for (int entry = 0; entry < LEDGER; entry++) begin
        if (drop_event) begin
          entry_live[entry] <= 1'b0;
        end else if (issue && (write_ptr == PTR_W'(entry))) begin
          entry_live[entry] <= 1'b1;
        end
      end
    end
  end

  // Response timer and quiet wait, counted as the specification states. The
  // wait counts only once no address is presented.
  logic [RUN_W-1:0] wait_count;
  logic [RUN_W-1:0] low_count;

  assign wait_run = wait_count + 1'b1;
  assign low_run  = low_count + 1'b1;

  always_ff @(posedge clk) begin
    if (rst) begin
      quiet      <= 1'b1;
      wait_count <= '0;
      low_count  <= '0;
    end else begin
      if (fault_event) begin
        quiet <= 1'b1;
      end else if (leave_quiet) begin
        quiet <= 1'b0;
      end
      wait_count <= (quiet || beat || fault_event || (taken == '0)) ? '0
          : (wait_count < RUN_W'(resp_limit)) ? wait_run : wait_count;
      low_count <= (!quiet || beat || shown_late) ? '0
          : (low_count < RUN_W'(resp_limit)) ? low_run : low_count;
    end
  end

  // Grants leave on AR one at a time, in order, and none follows the end
  // of a frame's reads
  logic [WORD_ADDR_W-1:0] sent_addr;
  logic [3:0] sent_len;
  logic sent_held;
  logic stop_seen;
  logic arvalid_before;

  always_ff @(posedge clk) begin
    arvalid_before <= arvalid;
    if (rst) begin
      sent_held <= 1'b0;
      stop_seen <= 1'b0;
    end else begin
      if (issue) begin
        sent_addr <= issue_addr;
        sent_len  <= issue_len;
      end
      sent_held <= issue || (sent_held && !(arvalid && arready));
      stop_seen <= stop_event;
    end
  end

  // read_error follows each error response and time-out
  logic read_error_due;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_error_due <= 1'b0;
    end else begin
      read_error_due <= error_event || expect_timeout;
    end
  end

  // Engine state that the invariants read
  logic [1:0][WORD_ADDR_W-1:0] cut_addr;
  logic [1:0][WORD_ADDR_W-1:0] cut_next;
  logic [1:0][ROW_BEATS_W-1:0] cut_left;
  logic [1:0][HEIGHT_W-1:0] cut_row;
  logic [1:0] cut_done;
  logic ar_valid;
  logic [WORD_ADDR_W-1:0] ar_addr;
  logic [3:0] ar_len;
  logic [1:0][HEIGHT_W-1:0] rows_counted;

  assign cut_addr[0] = u_fetch.g_cut[0].u_cut.addr;
  assign cut_addr[1] = u_fetch.g_cut[1].u_cut.addr;
  // The cutter advances its next row base a cycle after the load of a
  // plane base and after the grant that takes a row, so in that cycle it is
  // one stride behind the model
  logic [1:0] cut_advance;

  assign cut_advance[0] = u_fetch.g_cut[0].u_cut.advance;
  assign cut_advance[1] = u_fetch.g_cut[1].u_cut.advance;
  assign cut_next[0] = u_fetch.g_cut[0].u_cut.next_row +
      (cut_advance[0] ? WORD_ADDR_W'(stride[0]) : '0);
  assign cut_next[1] = u_fetch.g_cut[1].u_cut.next_row +
      (cut_advance[1] ? WORD_ADDR_W'(stride[1]) : '0);
  assign cut_left[0] = u_fetch.g_cut[0].u_cut.left;
  assign cut_left[1] = u_fetch.g_cut[1].u_cut.left;
  assign cut_row[0] = u_fetch.g_cut[0].u_cut.row;
  assign cut_row[1] = u_fetch.g_cut[1].u_cut.row;
  assign cut_done[0] = u_fetch.g_cut[0].u_cut.done;
  assign cut_done[1] = u_fetch.g_cut[1].u_cut.done;
  assign ar_valid = u_fetch.ar_valid;
  assign ar_addr = u_fetch.ar_addr;
  assign ar_len = u_fetch.ar_len;
  assign rows_counted = u_fetch.rows_counted;

  // The address channel in and out of reset, and the engine's copy of the
  // answered rows
  always_comb begin
    if (rst) begin
      assert (!arvalid && !rready);
    end else begin
      assert (rready);
      assert (rows_counted[0] == y_rows_before && rows_counted[1] == uv_rows_before);
    end
  end

`ifdef CHECK_ORDER
  // Requests: each row of each plane once, in order, after it is answered,
  // and on AR as granted
  always_comb begin
    if (!rst) begin
      if (issue) begin
        assert (issue_addr == expect_addr[issue_plane]);
        assert ((ROW_BEATS_W + 1)'(issue_len) + 1'b1 == longest);
        assert (row[issue_plane] < rows_ok[issue_plane]);
        assert (row[issue_plane] < rows[issue_plane]);
      end
      if (arvalid) begin
        assert (sent_held);
        assert (araddr == {sent_addr, 4'b0});
        assert (arlen == 8'(sent_len));
        assert (arid == '0 && arsize == 3'd4 && arburst == 2'd1);
        assert (arcache == 4'b0011 && arprot == 3'b000);
        assert ((32'(araddr[11:4]) + 32'(arlen)) < 256);
      end
    end
  end

  // Invariants that close the induction: each cutter holds the model's next
  // burst, and the address register holds the last grant until it is taken
  always_comb begin
    if (!rst) begin
      for (int plane = 0; plane < 2; plane++) begin
        if (!loaded) begin
          assert (cut_done[plane]);
        end else begin
          assert (cut_row[plane] == row[plane]);
          assert (row[plane] <= rows[plane]);
          assert (cut_done[plane] == (row[plane] == rows[plane]));
          if (!cut_done[plane]) begin
            assert (cut_addr[plane] == expect_addr[plane]);
            assert (cut_next[plane] == expect_next[plane]);
            assert (offset[plane] < row_beats);
            assert (cut_left[plane] == row_beats - offset[plane]);
          end
        end
      end
      assert (sent_held == ar_valid);
      if (ar_valid) begin
        assert (ar_addr == sent_addr && ar_len == sent_len);
        assert ((32'(sent_addr[7:0]) + 32'(sent_len)) < 256);
      end
    end
  end
`endif

`ifdef CHECK_BEATS
  // Grants only while the frame reads, never in the quiet wait, never in the
  // cycle of an event that ends the reads, and the first one of a frame only
  // once no earlier burst is outstanding
  always_comb begin
    if (!rst) begin
      if (issue) begin
        assert (reading && !quiet && !stop_event);
        assert (!first_due || (held == '0));
        assert (held < HELD_W'(LEDGER));
      end
      if (stop_seen && arvalid) assert (arvalid_before);
    end
  end

  // Beats: each lands in its plane's FIFO unless the specification drops it
  always_comb begin
    if (!rst) begin
      assert (push == expect_push);
      assert (!push || (push_plane == head_plane));
      assert (!push || (fifo_count[push_plane] < COUNT_W'(FIFO_DEPTH)));
      assert (design_order == expect_order);
      assert (design_timeout == expect_timeout);
      assert (design_bus_error == error_event);
      assert (design_quiet == quiet);
      assert (link.read_error == read_error_due);
    end
  end

  // Invariants that close the induction: the engine's ledger, counters and
  // frame state match the model, and each FIFO has room for the beats owed
  logic [LEDGER-1:0][5:0] ledger_entries;
  logic [PTR_W-1:0] ledger_write;
  logic [PTR_W-1:0] ledger_read;
  logic [HELD_W-1:0] ledger_held;
  logic [HELD_W-1:0] ledger_drop;
  logic ledger_waiting;
  logic [3:0] ledger_beat;
  logic [RUN_W-1:0] ledger_wait;
  logic [RUN_W-1:0] ledger_low;
  logic ledger_wait_due;
  logic ledger_low_due;
  logic frame_on;
  logic frame_fail;
  logic hold;
  logic [1:0][COUNT_W-1:0] pending;
  logic [1:0][2:0] head_count;
  logic [1:0][$clog2(FIFO_DEPTH/2+1)-1:0] ram_pairs;
  logic [1:0] read_flight;
  logic [1:0] pair_pending;
  logic [1:0] assembly;
  logic [1:0] read_slot;
  logic [1:0][COUNT_W+4:0] owed;
  logic [HELD_W-1:0] age;

  assign ledger_entries = u_fetch.u_ledger.entries;
  assign ledger_write = u_fetch.u_ledger.write_ptr;
  assign ledger_read = u_fetch.u_ledger.read_ptr;
  assign ledger_held = u_fetch.u_ledger.outstanding;
  assign ledger_drop = u_fetch.u_ledger.drop_count;
  assign ledger_waiting = u_fetch.u_ledger.waiting;
  assign ledger_beat = u_fetch.u_ledger.beat_index;
  assign ledger_wait = u_fetch.u_ledger.wait_count;
  assign ledger_low = u_fetch.u_ledger.low_count;
  assign ledger_wait_due = u_fetch.u_ledger.wait_due;
  assign ledger_low_due = u_fetch.u_ledger.low_due;
  assign frame_on = u_fetch.frame_on;
  assign frame_fail = u_fetch.frame_fail;
  assign hold = u_fetch.hold;
  assign pending = u_fetch.pending;
  assign head_count[0] = u_fetch.u_y.u_fifo.head_count;
  assign head_count[1] = u_fetch.u_uv.u_fifo.head_count;
  assign ram_pairs[0] = u_fetch.u_y.u_fifo.ram_pairs;
  assign ram_pairs[1] = u_fetch.u_uv.u_fifo.ram_pairs;
  assign read_flight[0] = u_fetch.u_y.u_fifo.read_flight;
  assign read_flight[1] = u_fetch.u_uv.u_fifo.read_flight;
  assign pair_pending[0] = u_fetch.u_y.u_fifo.pending_valid;
  assign pair_pending[1] = u_fetch.u_uv.u_fifo.pending_valid;
  assign assembly[0] = u_fetch.u_y.u_fifo.assembly_valid;
  assign assembly[1] = u_fetch.u_uv.u_fifo.assembly_valid;
  assign read_slot[0] = u_fetch.u_y.u_fifo.slot;
  assign read_slot[1] = u_fetch.u_uv.u_fifo.slot;

  // Beats each plane is still owed by its live bursts
  always_comb begin
    owed = '0;
    for (int entry = 0; entry < LEDGER; entry++) begin
      age = {1'b0, PTR_W'(PTR_W'(entry) - read_ptr)};
      if (age < held && entry_live[entry]) begin
        owed[entry_plane[entry]] = owed[entry_plane[entry]] + (COUNT_W + 5)'(entry_len[entry]) + 1'b1;
      end
    end
    if (held != '0 && head_live) begin
      owed[head_plane] = owed[head_plane] - (COUNT_W + 5)'(beat_index);
    end
  end

  always_comb begin
    if (!rst) begin
      assert (ledger_write == write_ptr && ledger_read == read_ptr && ledger_held == held);
      assert (ledger_waiting == waiting && ledger_beat == beat_index);
      assert (ledger_wait == wait_count && ledger_low == low_count);
      assert (ledger_wait_due == (wait_run >= RUN_W'(resp_limit)));
      assert (ledger_low_due == (low_run >= RUN_W'(resp_limit)));
      assert (write_ptr == read_ptr + PTR_W'(held));
      assert (held <= HELD_W'(LEDGER));
      assert (ledger_drop <= held);
      assert (!waiting || ((ar_valid || taken_late) && (held != '0)));
      assert (u_fetch.beat == beat && u_fetch.ar_taken == taken_late && u_fetch.ar_shown == shown_late);
      assert (!beat || (u_fetch.beat_last == beat_last && u_fetch.beat_error == beat_error));
      assert (!taken_late || (shown_late && !ar_valid));
      assert (!(quiet && ar_valid) || shown_late);
      assert (wait_count <= RUN_W'(resp_limit) && low_count <= RUN_W'(resp_limit));
      assert ((taken != '0) || (beat_index == '0));
      assert ((held == '0) || (beat_index <= entry_len[read_ptr]));
      assert (!quiet || (held == '0));
      assert (cut_done[0] || (cut_left[0] != '0));
      assert (cut_done[1] || (cut_left[1] != '0));
      for (int entry = 0; entry < LEDGER; entry++) begin
        if ({1'b0, PTR_W'(PTR_W'(entry) - read_ptr)} < held) begin
          assert (ledger_entries[entry][5] == entry_plane[entry]);
          assert (ledger_entries[entry][4:1] == entry_len[entry]);
          assert (entry_live[entry] == ({1'b0, PTR_W'(PTR_W'(entry) - read_ptr)} >= ledger_drop));
        end
      end
      assert (reading == (frame_on && !frame_fail));
      assert (!first_due || hold || (held == '0));
      for (int plane = 0; plane < 2; plane++) begin
        assert ((COUNT_W + 5)'(pending[plane]) == owed[plane]);
        assert (32'(fifo_count[plane]) + 32'(pending[plane]) <= FIFO_DEPTH);
        assert (32'(fifo_count[plane]) == 32'(head_count[plane]) + 2 * 32'(ram_pairs[plane])
            + 2 * 32'(read_flight[plane]) + 2 * 32'(pair_pending[plane]) + 32'(assembly[plane]));
        assert (head_count[plane] <= 3'd6);
        assert (!read_flight[plane] || (!read_slot[plane] && (head_count[plane] <= 3'd4)));
      end
    end
  end
`endif

`ifdef REACH
  // Note an address taken in the current quiet wait
  logic taken_in_wait;

  always_ff @(posedge clk) begin
    if (rst || !quiet) begin
      taken_in_wait <= 1'b0;
    end else if (arvalid && arready) begin
      taken_in_wait <= 1'b1;
    end
  end

  // Show that the proofs see real traffic: both planes pushed, rows and
  // pages cut, drops, every fault, an address taken in the quiet wait and
  // the wait ending after it, and a checked frame
  always_comb begin
    if (!rst) begin
      cover (push && !push_plane);
      cover (push && push_plane);
      cover (issue && row_end && (row[issue_plane] == 1));
      cover (issue && (page_left < row_left) && (page_left < 16));
      cover (answered && !head_live);
      cover (error_event);
      cover (expect_order);
      cover (expect_timeout);
      cover (!quiet && (held == HELD_W'(LEDGER)));
      cover (quiet && arvalid && arready);
      cover (leave_quiet && taken_in_wait);
      cover (link.ref_done);
      cover (link.read_error);
      cover (start && use_ref && flush);
    end
  end
`endif

  logic unused_bits;
  assign unused_bits = ^{
    busy, inj_done, y_ref.valid, y_ref.sof, y_ref.eol, y_ref.data, uv_ref.valid, uv_ref.sof,
    uv_ref.eol, uv_ref.data, fault.fault, fault.corrected, link.ref_done, link.ref_fail
  };

endmodule
