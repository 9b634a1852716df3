// Kloten-ISP shared definitions

package klt_pkg;

  // Frame limits
  localparam int unsigned MAX_WIDTH = 3840;
  localparam int unsigned MAX_PAIRS = MAX_WIDTH / 2;
  localparam int unsigned WIDTH_W = 12;
  localparam int unsigned HEIGHT_W = 12;
  localparam int unsigned PAIR_W = 11;

  // Pixel widths along the chain
  localparam int unsigned RAW_W = 12;
  localparam int unsigned LIN_W = 20;
  localparam int unsigned PIX_W = 14;
  localparam int unsigned YUV_W = 10;

  // SECDED check bits
  localparam int unsigned RAM_CHECK_W = 8;
  localparam int unsigned REG_CHECK_W = 7;
  localparam int unsigned REG_W = 32;
  localparam int unsigned REG_CODE_W = REG_W + REG_CHECK_W;

  // Elastic buffer and bus
  localparam int unsigned EB_DEPTH = 1024;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned CORR_W = 4;

  // Bayer phase: colour of the top-left pixel pair
  typedef enum logic [1:0] {
    BAYER_RGGB = 2'd0,
    BAYER_GRBG = 2'd1,
    BAYER_GBRG = 2'd2,
    BAYER_BGGR = 2'd3
  } bayer_e;

  // Colour of one CFA site
  typedef enum logic [1:0] {
    CFA_R  = 2'd0,
    CFA_GR = 2'd1,
    CFA_GB = 2'd2,
    CFA_B  = 2'd3
  } cfa_e;

  typedef enum logic {
    FMT_NV12 = 1'b0,
    FMT_P010 = 1'b1
  } format_e;

  // Fault status bit positions
  typedef enum int unsigned {
    FLT_EB_OVERFLOW = 0,
    FLT_MALFORMED   = 1,
    FLT_ECC_DATA    = 2,
    FLT_ECC_CONFIG  = 3,
    FLT_ECC_STAGING = 4,
    FLT_BUS_ERROR   = 5,
    FLT_BUS_TIMEOUT = 6,
    FLT_WATCHDOG    = 7,
    FLT_PROGRESS    = 8,
    FLT_COUNTER     = 9,
    FLT_ECC_BACKUP  = 10,
    FLT_TEST_FRAME  = 11,
    FLT_REF_CRC     = 12,
    FLT_READ_ORDER  = 13
  } fault_e;
  localparam int unsigned FAULT_W = 16;

  // Piecewise-linear curves
  localparam int unsigned PWL_KNEES = 16;
  localparam int unsigned PWL_SLOPE_W = 16;
  localparam int unsigned DEC_SLOPE_FRAC = 8;
  localparam int unsigned CMP_SLOPE_FRAC = 12;

  // Frame geometry, read by every pixel unit
  typedef struct packed {
    logic [WIDTH_W-1:0]  width;
    logic [HEIGHT_W-1:0] height;
    bayer_e              bayer;
  } geom_cfg_t;

  // -- ingress section --
  typedef enum logic [1:0] {
    TEST_BARS    = 2'd0,
    TEST_RAMP    = 2'd1,
    TEST_LFSR    = 2'd2,
    TEST_CHECKER = 2'd3
  } test_pattern_e;

  // test_pair: the test-frame sequence sends a second frame, mapped with the first one's grid
  typedef struct packed {
    test_pattern_e test_pattern;
    logic [1:0]    exposures;
    logic          test_pair;
  } ingress_cfg_t;

  // -- hdr section --
  localparam int unsigned MAX_EXPOSURES = 3;
  localparam int unsigned EXP_W = 2;
  localparam int unsigned HDR_STEPS = 2;
  localparam int unsigned HDR_RATIO_W = 17;
  localparam int unsigned HDR_RATIO_FRAC = 8;
  localparam int unsigned HDR_SLOPE_W = 17;
  localparam int unsigned HDR_SLOPE_SHIFT = 4;
  localparam int unsigned HDR_WEIGHT_FRAC = 12;
  localparam int unsigned STORE_BANKS = 4;
  localparam int unsigned STORE_WORDS = 16384;
  localparam int unsigned STORE_ADDR_W = 14;
  localparam int unsigned STORE_DATA_W = 2 * RAW_W;

  // Exposure 0 is the longest; step s blends exposure s (longer) with the shorter input
  typedef struct packed {
    logic [1:0]                               exposures;
    logic [MAX_EXPOSURES-1:0][3:0][RAW_W-1:0] black;
    logic [HDR_STEPS-1:0][HDR_RATIO_W-1:0]    ratio;
    logic [HDR_STEPS-1:0][RAW_W-1:0]          low;
    logic [HDR_STEPS-1:0][RAW_W-1:0]          high;
    logic [HDR_STEPS-1:0][HDR_SLOPE_W-1:0]    slope;
    logic [HDR_STEPS-1:0][RAW_W-1:0]          saturation;
  } hdr_cfg_t;

  // -- frontend section --
  typedef struct packed {
    logic [PWL_KNEES-1:0][RAW_W-1:0]       dec_x;
    logic [PWL_KNEES-1:0][LIN_W-1:0]       dec_y;
    logic [PWL_KNEES-1:0][PWL_SLOPE_W-1:0] dec_slope;
    logic [3:0][LIN_W-1:0]                 black;
    logic                                  dpc_enable;
    logic [LIN_W-1:0]                      dpc_threshold;
    logic                                  linear_input;
  } frontend_cfg_t;

  // -- shading section --
  localparam int unsigned SHD_GRID = 33;
  localparam int unsigned SHD_GAIN_W = 15;
  localparam int unsigned SHD_GAIN_FRAC = 12;
  localparam int unsigned WB_GAIN_W = 16;
  localparam int unsigned WB_GAIN_FRAC = 12;
  localparam int unsigned SHD_BANKS = 8;
  localparam int unsigned SHD_BANK_WORDS = 273;

  typedef struct packed {
    logic                      enable;
    logic [7:0]                cell_w;
    logic [7:0]                cell_h;
    logic [15:0]               step_x;
    logic [15:0]               step_y;
    logic [3:0][WB_GAIN_W-1:0] wb_gain;
  } shading_cfg_t;

  // -- tone section --
  localparam int unsigned TONE_ZONES_X = 32;
  localparam int unsigned TONE_ZONES_Y = 18;
  localparam int unsigned TONE_NODES = TONE_ZONES_X * TONE_ZONES_Y;
  localparam int unsigned TONE_NODE_ADDR_W = 10;
  localparam int unsigned TONE_LOG_W = 19;
  localparam int unsigned TONE_LOG_FRAC = 14;
  localparam int unsigned TONE_LOG_MAX = 327679;
  localparam int unsigned TONE_GAIN_W = 16;
  localparam int unsigned TONE_GAIN_FRAC = 12;
  localparam int unsigned TONE_GAIN_LIMIT = 16384;
  localparam int unsigned TONE_SUM_W = 40;
  localparam int unsigned TONE_FRAC_W = 12;
  localparam int unsigned TONE_WEIGHT_W = 16;
  localparam int unsigned TONE_WORD_W = 56;
  localparam int unsigned TONE_CURVE_NODES = 33;
  localparam int unsigned TONE_RANGE_ENTRIES = 17;
  localparam int unsigned TONE_STRENGTH_W = 9;
  localparam int unsigned TONE_ALPHA_W = 5;
  localparam int unsigned TONE_LIMIT_W = 15;
  localparam int unsigned TONE_AREAS = 4;
  localparam int unsigned TONE_GRID_FRAME_W = 24;
  localparam int unsigned TONE_LOOKUP_LATENCY = 4;

  typedef struct packed {
    logic [TONE_STRENGTH_W-1:0]                  strength;
    logic [TONE_ALPHA_W-1:0]                     alpha;
    logic [7:0]                                  weight_r;
    logic [7:0]                                  weight_g;
    logic [7:0]                                  weight_b;
    logic [5:0]                                  zone_cols;
    logic [4:0]                                  zone_rows;
    logic [7:0]                                  zone_w;
    logic [7:0]                                  zone_h;
    logic [15:0]                                 step_x;
    logic [15:0]                                 step_y;
    logic [15:0]                                 step_x_last;
    logic [15:0]                                 step_y_last;
    logic [TONE_LIMIT_W-1:0]                     boost;
    logic [TONE_LIMIT_W-1:0]                     cut;
    logic [TONE_AREAS-1:0][15:0]                 recip_mantissa;
    logic [TONE_AREAS-1:0][5:0]                  recip_shift;
    logic [TONE_CURVE_NODES-1:0][TONE_LOG_W-1:0] curve;
    logic [TONE_RANGE_ENTRIES-1:0][7:0]          range;
    logic [PWL_KNEES-1:0][LIN_W-1:0]             cmp_x;
    logic [PWL_KNEES-1:0][PIX_W-1:0]             cmp_y;
    logic [PWL_KNEES-1:0][PWL_SLOPE_W-1:0]       cmp_slope;
  } tone_cfg_t;

  // One node of the tone grid: mean log luma and signed log gain
  typedef struct packed {
    logic [TONE_LOG_W-1:0]         level;
    logic signed [TONE_GAIN_W-1:0] gain;
  } tone_node_t;

  // -- green section --
  localparam int unsigned GRN_RATIO_W = 12;
  localparam int unsigned GRN_RATIO_FRAC = 8;
  localparam int unsigned GRN_THRESH_W = 20;
  localparam logic [GRN_RATIO_W-1:0] GRN_RATIO_RESET = 12'h180;
  localparam logic [GRN_THRESH_W-1:0] GRN_T1_RESET = 20'h00200;
  localparam logic [GRN_THRESH_W-1:0] GRN_T2_RESET = 20'h02000;
  localparam logic [GRN_THRESH_W-1:0] GRN_DE_RESET = 20'h00400;

  typedef struct packed {
    logic [11:0] ratio;
    logic [19:0] t1;
    logic [19:0] t2;
    logic [19:0] de;
  } green_cfg_t;

  // -- cdiff section --
  localparam int unsigned CD_P1_ROWS = 7;
  localparam int unsigned CD_P2_ROWS = 3;
  localparam int unsigned CD_P1_PIX_W = 2 * PIX_W;
  localparam int unsigned CD_DIFF_W = PIX_W + 1;
  localparam int unsigned CD_P2_PIX_W = PIX_W + 2 * CD_DIFF_W;
  localparam int unsigned CD_HALF_W = PIX_W + 2;
  localparam int unsigned CD_STRENGTH_W = PIX_W + 3;
  localparam int unsigned CD_TOTAL_W = PIX_W + 5;
  localparam logic [11:0] CD_RATIO_RESET = 12'h180;
  localparam logic [19:0] CD_T1_RESET = 20'h00400;
  localparam logic [19:0] CD_T2_RESET = 20'h02000;
  localparam logic [19:0] CD_DE_RESET = 20'h00400;

  typedef struct packed {
    logic [11:0] ratio;
    logic [19:0] t1;
    logic [19:0] t2;
    logic [19:0] de;
  } cdiff_cfg_t;

  // -- color section --
  localparam int unsigned CCM_W = 16;
  localparam int unsigned CCM_FRAC = 12;
  localparam int unsigned GAMMA_ENTRIES = 1024;
  localparam int unsigned GAMMA_W = 12;
  localparam int unsigned GAMMA_COPIES = 6;
  localparam int unsigned GAMMA_WORDS = 512;
  localparam int unsigned CHROMA_SUM_W = YUV_W + 1;

  typedef struct packed {
    logic [8:0][CCM_W-1:0] ccm;
    logic [2:0][PIX_W:0]   offset;
    logic                  gamma_enable;
    logic                  full_range;
  } color_cfg_t;

  // -- stats section --
  localparam int unsigned STATS_ZONES_X = 16;
  localparam int unsigned STATS_ZONES_Y = 12;
  localparam int unsigned STATS_ZONES = STATS_ZONES_X * STATS_ZONES_Y;
  localparam int unsigned STATS_BINS = 256;
  localparam int unsigned STATS_WORDS = STATS_ZONES + STATS_BINS / 4;
  localparam int unsigned STATS_ADDR_W = 9;
  localparam int unsigned STATS_SUM_W = 32;
  localparam int unsigned LUMA_WEIGHT_R = 54;
  localparam int unsigned LUMA_WEIGHT_G = 183;
  localparam int unsigned LUMA_WEIGHT_B = 19;

  typedef struct packed {
    logic [7:0]       zone_w;
    logic [7:0]       zone_h;
    logic [PIX_W-1:0] clip_level;
  } stats_cfg_t;

  // -- dma section --
  localparam int unsigned DMA_FIFO_DEPTH = 256;
  localparam int unsigned DMA_BURST_DEPTH = 32;
  localparam int unsigned DMA_MAX_BEATS = 16;
  localparam int unsigned DMA_MAX_OUTSTANDING = 16;
  localparam int unsigned DMA_SLOTS = 2;
  localparam int unsigned DMA_FIFO_COUNT_W = $clog2(DMA_FIFO_DEPTH + 1);
  localparam int unsigned DMA_WORD_ADDR_W = AXI_ADDR_W - 4;
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] y_base;
    logic [AXI_ADDR_W-1:0] uv_base;
    logic [AXI_ADDR_W-1:0] y_base2;
    logic [AXI_ADDR_W-1:0] uv_base2;
    logic [15:0]           y_stride;
    logic [15:0]           uv_stride;
    logic [AXI_ADDR_W-1:0] stats_base;
    logic [AXI_ADDR_W-1:0] meta_base;
    format_e               format;
    logic                  stats_enable;
    logic                  alternate;
    logic [15:0]           resp_limit;
    logic [31:0]           expect_crc_y;
    logic [31:0]           expect_crc_uv;
    logic [31:0]           expect_crc_stats;
    logic [31:0]           expect2_crc_y;
    logic [31:0]           expect2_crc_uv;
    logic [31:0]           expect2_crc_stats;
    logic [1:0]            exposures;
  } dma_cfg_t;

  // Record status bits
  typedef enum int unsigned {
    REC_ABORTED    = 0,
    REC_BUS_ERROR  = 1,
    REC_MALFORMED  = 2,
    REC_RECOVERY   = 3,
    REC_STATS      = 4,
    REC_TEST_FRAME = 5,
    REC_TEST_FAIL  = 6,
    REC_GRID       = 7
  } record_status_e;
  localparam int unsigned REC_GRID_FRAME_LSB = 8;

  // Reference bits of record word 0x18, above the size fields
  localparam int unsigned REC_REF_USED = 30;
  localparam int unsigned REC_REF_FAILED = 31;

  // -- tnr section --
  localparam int unsigned TNR_ENTRIES = 17;
  localparam int unsigned TNR_K_W = 9;
  localparam int unsigned TNR_K_ONE = 256;
  localparam int unsigned TNR_MOTION_W = 14;
  localparam int unsigned TNR_SHIFT_W = 3;
  localparam int unsigned TNR_FIFO_DEPTH = 1024;
  localparam int unsigned TNR_MAX_OUTSTANDING = 16;

  typedef struct packed {
    logic                                enable;
    logic                                chroma_enable;
    logic [TNR_SHIFT_W-1:0]              shift;
    logic [TNR_ENTRIES-1:0][TNR_K_W-1:0] luma_table;
    logic [TNR_ENTRIES-1:0][TNR_K_W-1:0] chroma_table;
  } tnr_cfg_t;

  // -- safety section --
  typedef struct packed {
    logic               wdg_enable;
    logic [23:0]        wdg_open;
    logic [23:0]        wdg_close;
    logic [23:0]        progress_limit;
    logic [FAULT_W-1:0] pair_mask;
    logic [FAULT_W-1:0] irq_mask;
    logic               lock;
  } safety_cfg_t;

  // Committed configuration as the units see it
  typedef struct packed {
    geom_cfg_t     geom;
    ingress_cfg_t  ingress;
    hdr_cfg_t      hdr;
    frontend_cfg_t frontend;
    shading_cfg_t  shading;
    tone_cfg_t     tone;
    green_cfg_t    green;
    cdiff_cfg_t    cdiff;
    color_cfg_t    color;
    tnr_cfg_t      tnr;
    stats_cfg_t    stats;
    dma_cfg_t      dma;
    safety_cfg_t   safety;
  } cfg_t;

  // Fault injection request, fanned out from the register block
  localparam int unsigned INJ_TARGET_W = 8;
  localparam int unsigned INJ_BIT_W = 8;

  typedef enum logic [INJ_TARGET_W-1:0] {
    INJ_WORKING      = 8'd0,
    INJ_SHD_STAGING  = 8'd1,
    INJ_GAM_STAGING  = 8'd2,
    INJ_ELASTIC      = 8'd3,
    INJ_FRONTEND_ROW = 8'd4,
    INJ_GREEN_ROW    = 8'd5,
    INJ_CDIFF1_ROW   = 8'd6,
    INJ_CDIFF2_ROW   = 8'd7,
    INJ_CHROMA_ROW   = 8'd8,
    INJ_SHD_ACTIVE   = 8'd9,
    INJ_GAM_ACTIVE   = 8'd10,
    INJ_DMA_Y_FIFO   = 8'd11,
    INJ_DMA_UV_FIFO  = 8'd12,
    INJ_STATS_BANK   = 8'd13,
    INJ_DMA_STATS    = 8'd14,
    INJ_DMA_Y_BURST  = 8'd15,
    INJ_DMA_UV_BURST = 8'd16,
    INJ_DMA_W_ORDER  = 8'd17,
    INJ_DMA_B_ORDER  = 8'd18,
    INJ_STATS_HIST   = 8'd19,
    INJ_DMA_LEDGER   = 8'd20,
    INJ_HIST_RAM     = 8'd21,
    INJ_STORE_BANK0  = 8'd22,
    INJ_STORE_BANK1  = 8'd23,
    INJ_STORE_BANK2  = 8'd24,
    INJ_STORE_BANK3  = 8'd25,
    INJ_TONE_ROW0    = 8'd26,
    INJ_TONE_ROW1    = 8'd27,
    INJ_GRID_BANK0   = 8'd28,
    INJ_GRID_BANK1   = 8'd29,
    INJ_TNR_ROWS     = 8'd30,
    INJ_TNR_CHROMA   = 8'd31,
    INJ_TNR_Y_FIFO   = 8'd32,
    INJ_TNR_UV_FIFO  = 8'd33
  } inj_target_e;

  typedef struct packed {
    logic                    arm;
    logic                    double_flip;
    logic [INJ_TARGET_W-1:0] target;
    logic [INJ_BIT_W-1:0]    bit_index;
  } inj_req_t;

  // Colour of the site at (row, column) for a Bayer phase
  function automatic cfa_e cfa_at(bayer_e bayer, logic row_odd, logic col_odd);
    logic [1:0] site;
    site = {row_odd, col_odd} ^ {bayer[1], bayer[0]};
    case (site)
      2'b00:   return CFA_R;
      2'b01:   return CFA_GR;
      2'b10:   return CFA_GB;
      default: return CFA_B;
    endcase
  endfunction

endpackage
