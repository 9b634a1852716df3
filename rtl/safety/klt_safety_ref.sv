// Noise filter reference decision

module klt_safety_ref
  import klt_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst,
    input  geom_cfg_t                 geom,
    input  dma_cfg_t                  dma_cfg,
    input  logic                      tnr_enable,
           klt_tnr_if.seq             tnr,
    // Sequencer state and events
    input  logic                      grant,
    input  logic          [TAG_W-1:0] tag,
    input  logic                      count_odd,
    input  logic                      test_frame,
    input  logic                      test_second,
    input  logic                      test_armed,
    input  logic                      frame_active,
    input  logic                      frame_aborted,
    input  logic                      restart_request,
    input  logic                      overdue,
    input  logic                      bus_error,
    input  logic          [TAG_W-1:0] error_tag,
    // Frame in flight
    output logic                      reference_abort,
    output logic                      ref_used,
    output logic                      ref_failed
);

  // Bases and strides are multiples of 16 bytes, and their low bits read as 0
  localparam int unsigned ALIGN = 4;

  typedef struct packed {
    logic [WIDTH_W-1:0]        width;
    logic [HEIGHT_W-1:0]       height;
    format_e                   format;
    logic [15:ALIGN]           y_stride;
    logic [15:ALIGN]           uv_stride;
    logic [AXI_ADDR_W-1:ALIGN] y_base;
    logic [AXI_ADDR_W-1:ALIGN] uv_base;
    logic [AXI_ADDR_W-1:ALIGN] y_base2;
    logic [AXI_ADDR_W-1:ALIGN] uv_base2;
  } key_t;

  key_t key;
  key_t key_q;
  logic start_q;
  logic usable_q;
  logic used_q;
  logic failed_q;
  logic use_ref;
  logic fail_now;
  logic reference_error;
  logic key_match;
  logic unused_fields;

  // Pick the fields a reference must share with its frame
  always_comb begin
    key.width = geom.width;
    key.height = geom.height;
    key.format = dma_cfg.format;
    key.y_stride = dma_cfg.y_stride[15:ALIGN];
    key.uv_stride = dma_cfg.uv_stride[15:ALIGN];
    key.y_base = dma_cfg.y_base[AXI_ADDR_W-1:ALIGN];
    key.uv_base = dma_cfg.uv_base[AXI_ADDR_W-1:ALIGN];
    key.y_base2 = dma_cfg.y_base2[AXI_ADDR_W-1:ALIGN];
    key.uv_base2 = dma_cfg.uv_base2[AXI_ADDR_W-1:ALIGN];
  end

  assign key_match = key == key_q;

  // Decide in the cycle after the grant, when cfg holds the granted set. A
  // first test frame never reads, and usable_q already holds the rest of
  // what frame n-1 must have been.
  assign use_ref = start_q && tnr_enable && dma_cfg.alternate && usable_q && key_match &&
      !(test_frame && !test_second);

  assign tnr.start = start_q;
  assign tnr.use_ref = use_ref;
  assign tnr.y_base = count_odd ? dma_cfg.y_base : dma_cfg.y_base2;
  assign tnr.uv_base = count_odd ? dma_cfg.uv_base : dma_cfg.uv_base2;

  // Abort on a failed read of the reference, or on a write error of the frame
  // it is read from
  assign ref_used = start_q ? use_ref : used_q;
  assign reference_error = bus_error && error_tag == tag - 1'b1;
  assign reference_abort = frame_active && (tnr.read_error || (ref_used && reference_error));

  assign fail_now = frame_active && tnr.ref_done && tnr.ref_fail;
  assign ref_failed = failed_q || fail_now;

  // Keep what the next frame needs of this one
  always_ff @(posedge clk) begin
    if (rst) begin
      start_q  <= 1'b0;
      usable_q <= 1'b0;
      used_q   <= 1'b0;
      failed_q <= 1'b0;
    end else begin
      start_q <= grant;

      if (start_q) begin
        used_q   <= use_ref;
        failed_q <= 1'b0;
      end else if (fail_now) begin
        failed_q <= 1'b1;
      end

      // Only a test frame that opens a pair may serve the next frame, so the
      // first live frame after a test sequence has no reference. An overdue
      // response names no frame, so it counts against the frame started last.
      if (restart_request || frame_aborted || overdue || fail_now ||
          (bus_error && error_tag == tag)) begin
        usable_q <= 1'b0;
      end else if (start_q) begin
        usable_q <= dma_cfg.alternate && (!test_frame || test_armed);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_q) key_q <= key;
  end

  assign unused_fields = ^{geom.bayer, dma_cfg.y_stride[ALIGN-1:0], dma_cfg.uv_stride[ALIGN-1:0],
      dma_cfg.stats_base, dma_cfg.meta_base, dma_cfg.stats_enable, dma_cfg.resp_limit,
      dma_cfg.expect_crc_y, dma_cfg.expect_crc_uv, dma_cfg.expect_crc_stats, dma_cfg.expect2_crc_y,
      dma_cfg.expect2_crc_uv, dma_cfg.expect2_crc_stats, dma_cfg.exposures};

endmodule
