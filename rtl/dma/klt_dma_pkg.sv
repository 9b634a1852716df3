// DMA internal definitions

package klt_dma_pkg;
  import klt_pkg::*;

  // Requesters and W sources
  localparam int unsigned PLANES = 2;
  localparam int unsigned SOURCE_Y = 0;
  localparam int unsigned SOURCE_UV = 1;
  localparam int unsigned SOURCE_STATS = 2;
  localparam int unsigned SOURCE_RECORD = 3;
  localparam int unsigned DATA_SOURCES = 3;
  localparam int unsigned REQUESTERS = 4;
  localparam int unsigned SOURCE_W = 2;
  localparam int unsigned OUTSTANDING_W = $clog2(DMA_MAX_OUTSTANDING + 1);

  // 16-byte words in a row of either plane
  localparam int unsigned ROW_WORDS_W = WIDTH_W - 3;

  function automatic logic [ROW_WORDS_W-1:0] row_words_of(format_e format,
                                                          logic [WIDTH_W-1:0] width);
    return (format == FMT_P010) ? ROW_WORDS_W'(width >> 3) : ROW_WORDS_W'(width >> 4);
  endfunction

  // Frame settings latched with a descriptor
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [31:0]           frame_count;
    logic                  test;
    logic [AXI_ADDR_W-1:0] y_base;
    logic [AXI_ADDR_W-1:0] uv_base;
    logic [15:0]           y_stride;
    logic [15:0]           uv_stride;
    logic [AXI_ADDR_W-1:0] stats_base;
    logic [AXI_ADDR_W-1:0] meta_base;
    format_e               format;
    logic                  stats_enable;
    logic [31:0]           expect_crc_y;
    logic [31:0]           expect_crc_uv;
    logic [31:0]           expect_crc_stats;
    logic [WIDTH_W-1:0]    width;
    logic [HEIGHT_W-1:0]   height;
    logic [1:0]            exposures;
  } slot_cfg_t;

endpackage
