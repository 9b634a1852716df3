// DMA beat conservation harness

// Check every property group unless a task picks some
`ifndef CHECK_WORDS
`ifndef CHECK_TAKEN
`ifndef CHECK_OWED
`ifndef CHECK_LEDGER
`define CHECK_WORDS
`define CHECK_TAKEN
`define CHECK_OWED
`define CHECK_LEDGER
`endif
`endif
`endif
`endif

module dma_beats_formal
  import klt_pkg::*;
(
    input logic                             clk,
    input logic                             rst,
    input logic                             y_valid,
    input logic                             y_sof,
    input logic [           1:0][YUV_W-1:0] y_data,
    input logic                             uv_valid,
    input logic                             uv_sof,
    input logic [           1:0][YUV_W-1:0] uv_data,
    input logic                             desc_valid,
    input logic [     TAG_W-1:0]            desc_tag,
    input logic                             abort,
    input logic [     TAG_W-1:0]            abort_tag,
    input logic                             status_valid,
    input logic [     TAG_W-1:0]            status_tag,
    input logic                             status_aborted,
    input logic                             stats_enable,
    input logic                             bank_valid,
    input logic [AXI_DATA_W-1:0]            rd_data,
    input logic                             rd_error,
    input logic [           1:0]            rd_corrected,
    input logic                             awready,
    input logic                             wready,
    input logic                             bvalid,
    input logic [           1:0]            bresp
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned SOURCES = 3;
  localparam int unsigned REQUESTERS = 4;
  localparam int unsigned SOURCE_W = 2;
  localparam int unsigned OWED_W = 10;
`ifdef SMALL_BLOCK
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned BURST_DEPTH = 2;
  localparam int unsigned STATS_DEPTH = 4;
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned BLOCK_WORDS = 2;
`else
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned BURST_DEPTH = 4;
  localparam int unsigned STATS_DEPTH = 16;
  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned BLOCK_WORDS = STATS_WORDS;
`endif

  // Free constants: registers that hold an arbitrary initial value
  logic    [AXI_ADDR_W-1:0] y_base;
  logic    [AXI_ADDR_W-1:0] uv_base;
  logic    [AXI_ADDR_W-1:0] stats_base;
  format_e                  format;
  logic                     short_frame;
  logic                     watch_plane_bit;
  logic    [           2:0] watch_index;

  always_ff @(posedge clk) begin
    y_base          <= y_base;
    uv_base         <= uv_base;
    stats_base      <= stats_base;
    format          <= format;
    short_frame     <= short_frame;
    watch_plane_bit <= watch_plane_bit;
    watch_index     <= watch_index;
  end

  // Frame of 64x16 pixels, or 16x2 so that the statistics block starts within
  // the bound; NV12 or P010, free addresses
  cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.geom.width = short_frame ? WIDTH_W'(16) : WIDTH_W'(64);
    cfg.geom.height = short_frame ? HEIGHT_W'(2) : HEIGHT_W'(16);
    cfg.dma.y_base = {y_base[AXI_ADDR_W-1:4], 4'b0};
    cfg.dma.uv_base = {uv_base[AXI_ADDR_W-1:4], 4'b0};
    cfg.dma.y_stride = 16'd256;
    cfg.dma.uv_stride = 16'd256;
    cfg.dma.meta_base = '0;
    cfg.dma.format = format;
    cfg.dma.stats_enable = stats_enable;
    cfg.dma.stats_base = {stats_base[AXI_ADDR_W-1:4], 4'b0};
    cfg.dma.resp_limit = 16'hFFFF;
  end

  klt_frame_if frame ();
  klt_desc_if desc ();
  klt_pix_if #(.LANE_W(YUV_W)) y_in ();
  klt_pix_if #(.LANE_W(YUV_W)) uv_in ();
  klt_stats_if stats ();
  klt_fault_if fault ();
  klt_tnr_if tnr_link ();

  assign frame.flush = 1'b0;
  assign y_in.valid = y_valid;
  assign y_in.sof = y_sof;
  assign y_in.eol = 1'b0;
  assign y_in.data = y_data;
  assign uv_in.valid = uv_valid;
  assign uv_in.sof = uv_sof;
  assign uv_in.eol = 1'b0;
  assign uv_in.data = uv_data;
  assign desc.desc_valid = desc_valid;
  assign desc.desc_tag = desc_tag;
  assign desc.desc_frame = 32'(desc_tag);
  assign desc.desc_test = 1'b0;
  assign desc.desc_test_second = 1'b0;
  assign desc.abort = abort;
  assign desc.abort_tag = abort_tag;
  assign desc.status_valid = status_valid;
  assign desc.status_tag = status_tag;
  assign desc.status_corrected = '0;
  assign desc.status_faults = '0;
  assign desc.status_aborted = status_aborted;
  assign desc.status_grid_valid = 1'b0;
  assign desc.status_grid_frame = '0;
  assign desc.status_ref_used = 1'b0;
  assign desc.status_ref_failed = 1'b0;
  assign desc.status_read_error = 1'b0;
  assign stats.bank_valid = bank_valid;
  assign stats.bank = 1'b0;
  assign stats.rd_data = rd_data;
  assign stats.rd_error = rd_error;
  assign stats.rd_corrected = rd_corrected;

  logic [AXI_ADDR_W-1:0] awaddr;
  logic [           7:0] awlen;
  logic                  awvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic                  wlast;
  logic                  wvalid;
  logic                  bready;

  klt_dma #(
      .FIFO_DEPTH (FIFO_DEPTH),
      .BURST_DEPTH(BURST_DEPTH),
      .STATS_DEPTH(STATS_DEPTH),
      .ORDER_DEPTH(ORDER_DEPTH),
      .BLOCK_WORDS(BLOCK_WORDS)
  ) u_dma (
      .clk          (clk),
      .rst          (rst),
      .geom         (cfg.geom),
      .cfg          (cfg.dma),
      .frame        (frame),
      .desc         (desc),
      .tnr          (tnr_link),
      .y_in         (y_in),
      .uv_in        (uv_in),
      .stats        (stats),
      .m_axi_awid   (),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    ('0),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .fault        (fault),
      .inj          ('0),
      .inj_done     ()
  );

  // Start in reset
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (rst);
  end

  // Responses only for bursts in flight
  logic [COUNT_W-1:0] in_flight;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + COUNT_W'(awvalid && awready) - COUNT_W'(bvalid && bready);
    end
  end

  always_comb begin
    if (in_flight == '0) assume (!bvalid);
  end

  // Count words through each FIFO
  logic [SOURCES-1:0][COUNT_W-1:0] pushed;
  logic [SOURCES-1:0][COUNT_W-1:0] sent;
  logic [SOURCES-1:0][COUNT_W-1:0] dropped;
  logic [COUNT_W-1:0]              loaded;
  logic [COUNT_W-1:0]              accepted;

  always_ff @(posedge clk) begin
    if (rst) begin
      pushed   <= '0;
      sent     <= '0;
      dropped  <= '0;
      loaded   <= '0;
      accepted <= '0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        pushed[source] <= pushed[source] + COUNT_W'(u_dma.data_push[source]);
        sent[source] <= sent[source]
            + COUNT_W'(u_dma.beat_send && u_dma.burst_source == 2'(source));
        dropped[source] <= dropped[source]
            + COUNT_W'(u_dma.beat_drop && u_dma.burst_source == 2'(source))
            + COUNT_W'(u_dma.purge[source]);
      end
      if (u_dma.stats_clear) begin
        dropped[2] <= dropped[2] + COUNT_W'(u_dma.data_count[2]);
      end
      loaded   <= loaded + COUNT_W'(u_dma.beat_send);
      accepted <= accepted + COUNT_W'(wvalid && wready);
    end
  end

  // Count the beats of every burst that the W engine starts, the record
  // included, against the beats it takes from the burst's source. The
  // bursts are counted as the W engine starts them, from the W order entry
  // or from the ledger, so the count needs no reasoning through the queue's
  // check bits.
  logic [REQUESTERS-1:0][COUNT_W-1:0] ordered;
  logic [REQUESTERS-1:0][COUNT_W-1:0] taken;
  logic [  SOURCE_W-1:0]              start_source;

  assign start_source = u_dma.u_write.use_ledger ? u_dma.u_write.ledger_source
      : u_dma.u_write.head_source;

  always_ff @(posedge clk) begin
    if (rst) begin
      ordered <= '0;
      taken   <= '0;
    end else begin
      for (int source = 0; source < REQUESTERS; source++) begin
        if (u_dma.burst_start && start_source == 2'(source)) begin
          ordered[source] <= ordered[source] + COUNT_W'(u_dma.start_len) + 1'b1;
        end
        taken[source] <= taken[source] + COUNT_W'((u_dma.beat_send || u_dma.beat_drop)
            && u_dma.burst_source == 2'(source));
      end
    end
  end

  // Count the beats and the WLAST beats owed to the bursts sent on AW
  logic [OWED_W-1:0] beats_owed;
  logic [OWED_W-1:0] lasts_owed;
  logic              sent_burst;
  logic              last_loaded;

  assign sent_burst  = u_dma.issue && !u_dma.issue_discard;
  assign last_loaded = u_dma.beat_send && u_dma.u_write.burst_last_beat;

  always_ff @(posedge clk) begin
    if (rst) begin
      beats_owed <= '0;
      lasts_owed <= '0;
    end else begin
      beats_owed <= beats_owed + (sent_burst ? OWED_W'(u_dma.issue_len) + 1'b1 : '0)
          - OWED_W'(u_dma.beat_send);
      lasts_owed <= lasts_owed + OWED_W'(sent_burst) - OWED_W'(last_loaded);
    end
  end

  // Follow one chosen word of one plane from push to W
  logic                  watch_taken;
  logic [AXI_DATA_W-1:0] watch_word;
  logic                  watch_loaded;
  logic                  watch_check;

  always_ff @(posedge clk) begin
    if (rst) begin
      watch_taken  <= 1'b0;
      watch_loaded <= 1'b0;
      watch_check  <= 1'b0;
    end else begin
      watch_check <= 1'b0;
      if (u_dma.data_push[watch_plane_bit] && pushed[watch_plane_bit] == COUNT_W'(watch_index)) begin
        watch_taken <= 1'b1;
        watch_word  <= u_dma.u_y.word;
        if (watch_plane_bit) watch_word <= u_dma.u_uv.word;
      end
      if (u_dma.beat_send && u_dma.burst_source == {1'b0, watch_plane_bit}
          && sent[watch_plane_bit] + dropped[watch_plane_bit] == COUNT_W'(watch_index)) begin
        watch_loaded <= 1'b1;
        watch_check  <= 1'b1;
      end
    end
  end

`ifdef WATCH_DATA
  // Number every beat so that words are distinct and known
  logic [COUNT_W-1:0] y_beats;
  logic [COUNT_W-1:0] uv_beats;

  always_ff @(posedge clk) begin
    if (rst) begin
      y_beats  <= '0;
      uv_beats <= '0;
    end else begin
      y_beats  <= y_beats + COUNT_W'(y_in.valid && y_in.ready);
      uv_beats <= uv_beats + COUNT_W'(uv_in.valid && uv_in.ready);
    end
  end

  always_comb begin
    assume (y_data == {YUV_W'(y_beats), ~YUV_W'(y_beats)});
    assume (uv_data == {~YUV_W'(uv_beats), YUV_W'(uv_beats)});
  end
`endif

  // Split the data check into parallel tasks by plane and format, at 64x16
`ifdef WATCH_PLANE
  always_comb begin
    assume (watch_plane_bit == 1'(`WATCH_PLANE));
    assume (format == format_e'(`WATCH_FORMAT));
    assume (!short_frame);
  end
`endif

  // Keep to short frames at fixed addresses, so that the short block and the
  // record reach W within the bound. The block starts one word before a
  // 16-word boundary, so it is cut into two bursts.
`ifdef SMALL_BLOCK
  always_comb begin
    assume (short_frame);
    assume (y_base == AXI_ADDR_W'('h1_0000) && uv_base == AXI_ADDR_W'('h2_0000));
    assume (stats_base == AXI_ADDR_W'('h3_00F0));
  end
`endif

  // Steer the cover run to a clean short frame with statistics
`ifdef REACH_STATS
  always_comb begin
    assume (short_frame);
    assume (stats_enable);
    assume (!abort);
    assume (!status_aborted);
    assume (!rd_error);
    if (started) assume (!rst);
  end
`ifdef SMALL_BLOCK
  // Keep every handshake ready, so that the record comes within the bound
  always_comb begin
    assume (awready && wready && bank_valid);
    assume (y_valid && uv_valid && !abort);
    assume (y_data == '0 && uv_data == '0 && rd_data == '0 && rd_corrected == '0);
  end
`endif
`endif

  // Reach a granted statistics burst, and with the short block a statistics
  // beat and a record beat on W, within the bound
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      cover (u_dma.grant[2]);
`ifdef SMALL_BLOCK
      cover (u_dma.beat_send && u_dma.burst_source == 2'(SOURCES));
      cover (u_dma.beat_send && u_dma.burst_source == 2'(SOURCES - 1));
      cover (u_dma.desc.done);
`endif
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (started && !rst) begin
`ifdef CHECK_WORDS
      for (int source = 0; source < SOURCES; source++) begin
        assert (pushed[source] == sent[source] + dropped[source]
                + COUNT_W'(u_dma.data_count[source]));
      end
      assert (loaded == accepted + COUNT_W'(wvalid));
`endif
`ifdef CHECK_TAKEN
      for (int source = 0; source < REQUESTERS; source++) begin
        assert (taken[source] <= ordered[source]);
        if (!u_dma.burst_active) begin
          assert (taken[source] == ordered[source]);
        end
      end
`endif
`ifdef CHECK_OWED
      // Every burst sent on AW gets its AWLEN + 1 beats and one WLAST
      if (u_dma.beat_send) assert (beats_owed != '0);
      if (last_loaded) assert (lasts_owed != '0);
      if (!u_dma.burst_active && u_dma.u_ledger.w_pending == '0) begin
        assert (beats_owed == '0);
        assert (lasts_owed == '0);
      end
`endif
`ifdef CHECK_LEDGER
      // The ledger agrees with every intact W order entry of a sent burst
      if (u_dma.order_pop && !u_dma.u_write.head_broken && !u_dma.u_write.head_discard) begin
        assert (u_dma.ledger_sent);
        assert (u_dma.ledger_w_len == u_dma.u_write.head_len);
        assert (u_dma.ledger_w_source == u_dma.u_write.head_source);
      end
`endif
`ifdef WATCH_DATA
      if (watch_check) begin
        assert (watch_taken);
        assert (wdata == watch_word);
      end
`endif
    end
  end

endmodule
