// Noise filter reference fetch

module klt_tnr_fetch
  import klt_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH      = klt_pkg::TNR_FIFO_DEPTH,
    parameter int unsigned MAX_OUTSTANDING = klt_pkg::TNR_MAX_OUTSTANDING
) (
    input  logic                             clk,
    input  logic                             rst,
    input  geom_cfg_t                        geom,
    input  format_e                          format,
    input  logic            [          15:0] y_stride,
    input  logic            [          15:0] uv_stride,
    input  logic            [          15:0] resp_limit,
    input  logic                             flush,
           klt_tnr_if.unit                   link,
    output logic                             busy,
    output logic            [  AXI_ID_W-1:0] m_axi_arid,
    output logic            [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic            [           7:0] m_axi_arlen,
    output logic            [           2:0] m_axi_arsize,
    output logic            [           1:0] m_axi_arburst,
    output logic            [           3:0] m_axi_arcache,
    output logic            [           2:0] m_axi_arprot,
    output logic                             m_axi_arvalid,
    input  logic                             m_axi_arready,
    input  logic            [  AXI_ID_W-1:0] m_axi_rid,
    input  logic            [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic            [           1:0] m_axi_rresp,
    input  logic                             m_axi_rlast,
    input  logic                             m_axi_rvalid,
    output logic                             m_axi_rready,
           klt_pix_if.src                    y_ref,
           klt_pix_if.src                    uv_ref,
           klt_fault_if.src                  fault,
    input  inj_req_t                         inj,
    output logic                             inj_done
);

  localparam int unsigned WORD_ADDR_W = AXI_ADDR_W - 4;
  localparam int unsigned ROW_BEATS_W = 9;
  localparam int unsigned PLANES = 2;
  localparam int unsigned LUMA = 0;
  localparam int unsigned CHROMA = 1;
  localparam int unsigned OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned ROOM_W = COUNT_W + 1;

  // Plane geometry
  logic [ROW_BEATS_W-1:0] row_beats;
  logic [PLANES-1:0][HEIGHT_W-1:0] rows;
  logic [PAIR_W-1:0] pairs_last;

  assign row_beats = (format == FMT_P010) ? geom.width[WIDTH_W-1:3]
      : ROW_BEATS_W'(geom.width[WIDTH_W-1:4]);
  assign rows[LUMA] = geom.height;
  assign rows[CHROMA] = geom.height >> 1;
  assign pairs_last = geom.width[WIDTH_W-1:1] - 1'b1;

  // Frame state
  logic frame_on;
  logic frame_fail;
  logic hold;
  logic go;
  logic drop_all;
  logic bus_error;
  logic timeout;
  logic order_fault;
  logic forget;
  logic quiet;
  logic [OUTSTANDING_W-1:0] outstanding;

  assign drop_all = flush || link.start;

  // Track the frame's reads. A new frame waits until no burst of an earlier
  // one is outstanding. A flush in the cycle of a start aborts that frame, so
  // it never reads.
  always_ff @(posedge clk) begin
    if (rst) begin
      frame_on   <= 1'b0;
      frame_fail <= 1'b0;
      hold       <= 1'b0;
    end else if (link.start) begin
      frame_on   <= link.use_ref && !flush;
      frame_fail <= 1'b0;
      hold       <= 1'b1;
    end else begin
      if (flush) frame_on <= 1'b0;
      if (bus_error || forget) frame_fail <= 1'b1;
      if (outstanding == '0) hold <= 1'b0;
    end
  end

  // Present no address from the cycle after a flush, a start or a fault
  assign go = frame_on && !frame_fail && !hold && !quiet && !drop_all && !bus_error && !forget;

  // Cut each plane into bursts
  logic [PLANES-1:0][WORD_ADDR_W-1:0] cut_addr;
  logic [PLANES-1:0][4:0] cut_len;
  logic [PLANES-1:0][HEIGHT_W-1:0] cut_row;
  logic [PLANES-1:0][ROW_BEATS_W-1:0] cut_left;
  logic [PLANES-1:0] cut_last;
  logic [PLANES-1:0] cut_done;
  logic [PLANES-1:0] grant;
  logic [PLANES-1:0][WORD_ADDR_W-1:0] base;
  logic [PLANES-1:0][11:0] stride;
  logic load;

  assign load = link.start && link.use_ref;
  assign base[LUMA] = link.y_base[AXI_ADDR_W-1:4];
  assign base[CHROMA] = link.uv_base[AXI_ADDR_W-1:4];
  assign stride[LUMA] = y_stride[15:4];
  assign stride[CHROMA] = uv_stride[15:4];

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_cut
    klt_tnr_fetch_cut #(
        .ROW_BEATS_W(ROW_BEATS_W)
    ) u_cut (
        .clk      (clk),
        .rst      (rst),
        .load     (load),
        .base     (base[plane]),
        .stride   (stride[plane]),
        .row_beats(row_beats),
        .rows     (rows[plane]),
        .grant    (grant[plane]),
        .addr     (cut_addr[plane]),
        .len      (cut_len[plane]),
        .row      (cut_row[plane]),
        .left     (cut_left[plane]),
        .last     (cut_last[plane]),
        .done     (cut_done[plane])
    );
  end

  // Take the answered row counts through a register. They only grow while a
  // frame reads, and the first grant comes two cycles after start, so the
  // copy is never ahead of the link.
  logic [PLANES-1:0][HEIGHT_W-1:0] rows_ok;
  logic [PLANES-1:0][HEIGHT_W-1:0] rows_counted;

  assign rows_ok[LUMA]   = link.y_rows_ok;
  assign rows_ok[CHROMA] = link.uv_rows_ok;

  always_ff @(posedge clk) begin
    if (rst) begin
      rows_counted <= '0;
    end else begin
      rows_counted <= rows_ok;
    end
  end

  // Reserve FIFO room for every beat still to come
  logic [PLANES-1:0][COUNT_W-1:0] fifo_count;
  logic [PLANES-1:0][COUNT_W-1:0] pending;
  logic [PLANES-1:0][ROOM_W-1:0] reserved;
  logic [PLANES-1:0] room;
  logic [PLANES-1:0] answered;
  logic [PLANES-1:0] ready;
  logic push;
  logic push_plane;
  logic push_end;
  logic issue;
  logic slots_free;
  logic ar_free;

  assign slots_free = (outstanding < OUTSTANDING_W'(MAX_OUTSTANDING)) && ar_free;

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_room
    assign reserved[plane] = ROOM_W'(fifo_count[plane]) + ROOM_W'(pending[plane]);
    assign room[plane] = (reserved[plane] + ROOM_W'(cut_len[plane])) <= ROOM_W'(FIFO_DEPTH);
    assign answered[plane] = (cut_row[plane] < rows_counted[plane]);
    assign ready[plane] = go && !cut_done[plane] && room[plane] && answered[plane] && slots_free;

    always_ff @(posedge clk) begin
      if (rst || drop_all || bus_error || forget) begin
        pending[plane] <= '0;
      end else begin
        pending[plane] <= pending[plane] + (grant[plane] ? COUNT_W'(cut_len[plane]) : '0)
            - COUNT_W'(push && (push_plane == 1'(plane)));
      end
    end
  end

  // Take the plane with the fewer beats held or to come, luma on a tie
  assign grant[LUMA] = ready[LUMA] && (!ready[CHROMA] || (reserved[LUMA] <= reserved[CHROMA]));
  assign grant[CHROMA] = ready[CHROMA] && !grant[LUMA];
  assign issue = |grant;

  logic [WORD_ADDR_W-1:0] issue_addr;
  logic [3:0] issue_len;
  logic issue_plane;
  logic issue_last;

  assign issue_plane = grant[CHROMA];
  assign issue_addr  = cut_addr[issue_plane];
  assign issue_len   = 4'(cut_len[issue_plane] - 1'b1);
  assign issue_last  = cut_last[issue_plane];

  // Present one address at a time from a register. A grant needs the
  // register empty, and the ledger sees the handshake and the address one
  // cycle late, as it sees R, so ARREADY reaches only these flops.
  logic ar_valid;
  logic ar_taken;
  logic ar_shown;
  logic [WORD_ADDR_W-1:0] ar_addr;
  logic [3:0] ar_len;

  assign ar_free = !ar_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      ar_valid <= 1'b0;
      ar_taken <= 1'b0;
      ar_shown <= 1'b0;
    end else begin
      if (issue) begin
        ar_valid <= 1'b1;
      end else if (m_axi_arready) begin
        ar_valid <= 1'b0;
      end
      ar_taken <= ar_valid && m_axi_arready;
      ar_shown <= ar_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ar_addr <= issue_addr;
      ar_len  <= issue_len;
    end
  end

  assign m_axi_arid = '0;
  assign m_axi_araddr = {ar_addr, 4'b0};
  assign m_axi_arlen = 8'(ar_len);
  assign m_axi_arsize = 3'd4;
  assign m_axi_arburst = 2'd1;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;
  assign m_axi_arvalid = ar_valid && !rst;

  // Register the whole R channel at the port. Room for every beat is
  // reserved at the grant, so RREADY stays high and needs no skid buffer.
  logic beat;
  logic beat_last;
  logic beat_error;
  logic [AXI_DATA_W-1:0] beat_data;

  assign m_axi_rready = !rst;

  always_ff @(posedge clk) begin
    if (rst) begin
      beat <= 1'b0;
    end else begin
      beat <= m_axi_rvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid) begin
      beat_last  <= m_axi_rlast;
      beat_error <= m_axi_rresp[1];
      beat_data  <= m_axi_rdata;
    end
  end

  // Match read beats with the bursts granted
  klt_tnr_fetch_ledger #(
      .DEPTH(MAX_OUTSTANDING)
  ) u_ledger (
      .clk        (clk),
      .rst        (rst),
      .issue      (issue),
      .issue_plane(issue_plane),
      .issue_len  (issue_len),
      .issue_last (issue_last),
      .ar_taken   (ar_taken),
      .ar_shown   (ar_shown),
      .drop_all   (drop_all),
      .resp_limit (resp_limit),
      .beat       (beat),
      .beat_last  (beat_last),
      .beat_error (beat_error),
      .push       (push),
      .push_plane (push_plane),
      .push_end   (push_end),
      .bus_error  (bus_error),
      .timeout    (timeout),
      .order_fault(order_fault),
      .forget     (forget),
      .quiet      (quiet),
      .outstanding(outstanding)
  );

  // Queue and unpack each plane
  logic [PLANES-1:0] plane_push;
  logic [PLANES-1:0][1:0] plane_fixed;
  logic [PLANES-1:0] plane_broken;
  logic [PLANES-1:0] plane_inj_done;

  assign plane_push[LUMA]   = push && !push_plane;
  assign plane_push[CHROMA] = push && push_plane;

  klt_tnr_fetch_unpack #(
      .DEPTH (FIFO_DEPTH),
      .TARGET(INJ_TNR_Y_FIFO)
  ) u_y (
      .clk          (clk),
      .rst          (rst),
      .clear        (flush),
      .restart      (link.start),
      .format       (format),
      .pairs_last   (pairs_last),
      .push         (plane_push[LUMA]),
      .wdata        (beat_data),
      .count        (fifo_count[LUMA]),
      .out          (y_ref),
      .corrected    (plane_fixed[LUMA]),
      .uncorrectable(plane_broken[LUMA]),
      .inj          (inj),
      .inj_done     (plane_inj_done[LUMA])
  );

  klt_tnr_fetch_unpack #(
      .DEPTH (FIFO_DEPTH),
      .TARGET(INJ_TNR_UV_FIFO)
  ) u_uv (
      .clk          (clk),
      .rst          (rst),
      .clear        (flush),
      .restart      (link.start),
      .format       (format),
      .pairs_last   (pairs_last),
      .push         (plane_push[CHROMA]),
      .wdata        (beat_data),
      .count        (fifo_count[CHROMA]),
      .out          (uv_ref),
      .corrected    (plane_fixed[CHROMA]),
      .uncorrectable(plane_broken[CHROMA]),
      .inj          (inj),
      .inj_done     (plane_inj_done[CHROMA])
  );

  assign inj_done = |plane_inj_done;

  // Check each plane's CRC two cycles after its last beat, against the CRC
  // that the link gives then. It is final once the plane's last row is
  // counted, which its last burst had to wait for.
  logic [PLANES-1:0] crc_first;
  logic [PLANES-1:0][31:0] crc;
  logic [PLANES-1:0][31:0] crc_expected;
  logic [PLANES-1:0][1:0] end_delay;
  logic [PLANES-1:0] checked;
  logic [PLANES-1:0] differ;
  logic restart;

  assign restart = flush || link.start;
  assign crc_expected[LUMA] = link.crc_y;
  assign crc_expected[CHROMA] = link.crc_uv;

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_crc
    klt_crc32 u_crc (
        .clk  (clk),
        .rst  (rst),
        .valid(plane_push[plane]),
        .start(crc_first[plane]),
        .data (beat_data),
        .bytes(5'd16),
        .crc  (crc[plane])
    );

    always_ff @(posedge clk) begin
      if (rst || restart) begin
        crc_first[plane] <= 1'b1;
        end_delay[plane] <= '0;
        checked[plane]   <= 1'b0;
        differ[plane]    <= 1'b0;
      end else begin
        if (plane_push[plane]) crc_first[plane] <= 1'b0;
        end_delay[plane] <= {end_delay[plane][0], plane_push[plane] && push_end};
        if (end_delay[plane][1]) begin
          checked[plane] <= 1'b1;
          differ[plane]  <= (crc[plane] != crc_expected[plane]);
        end
      end
    end
  end

  // Report the outcome once both planes are checked
  logic reported;
  logic outcome;
  logic mismatch;

  assign outcome  = (&checked) && !reported && !frame_fail;
  assign mismatch = |differ;

  always_ff @(posedge clk) begin
    if (rst) begin
      reported        <= 1'b0;
      link.ref_done   <= 1'b0;
      link.ref_fail   <= 1'b0;
      link.read_error <= 1'b0;
    end else begin
      if (restart) begin
        reported <= 1'b0;
      end else if (outcome) begin
        reported <= 1'b1;
      end
      link.ref_done   <= outcome && !restart;
      link.ref_fail   <= outcome && !restart && mismatch;
      link.read_error <= bus_error || timeout;
    end
  end

  // Faults and corrected errors
  logic [FAULT_W-1:0] fault_now;

  always_comb begin
    fault_now = '0;
    fault_now[FLT_BUS_ERROR] = bus_error;
    fault_now[FLT_BUS_TIMEOUT] = timeout;
    fault_now[FLT_READ_ORDER] = order_fault;
    fault_now[FLT_REF_CRC] = outcome && !restart && mismatch;
    fault_now[FLT_ECC_DATA] = |plane_broken;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      fault.fault     <= '0;
      fault.corrected <= '0;
    end else begin
      fault.fault     <= fault_now;
      fault.corrected <= CORR_W'(plane_fixed[LUMA]) + CORR_W'(plane_fixed[CHROMA]);
    end
  end

  // Held beats, an address on AR, or bursts granted and not yet answered
  // outside the quiet wait
  assign busy = (fifo_count[LUMA] != '0) || (fifo_count[CHROMA] != '0) || (outstanding != '0) ||
      ar_valid;

  logic unused_bits;
  assign unused_bits = ^{
    m_axi_rid,
    m_axi_rresp[0],
    geom.bayer,
    cut_left,
    link.y_base[3:0],
    link.uv_base[3:0],
    y_stride[3:0],
    uv_stride[3:0]
  };

endmodule
