// Register map of the configuration set

package klt_regs_pkg;
  import klt_pkg::*;

  localparam int unsigned CFG_WORDS = 212;
  localparam int unsigned SLOT_W = 8;

  // Direct register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 16'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 16'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_FRAME_COUNT = 16'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CORR_COUNT = 16'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_STATUS = 16'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_TEST_DROPPED = 16'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_WDG_SERVICE = 16'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_INJ_CTRL = 16'h030;
  localparam logic [31:0] ID_VALUE = 32'h4B4C_5449;
  localparam logic [31:0] WDG_MAGIC = 32'h5AA5_C33C;

  // CTRL bits
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_STOP = 1;
  localparam int unsigned CTRL_COMMIT = 2;
  localparam int unsigned CTRL_TEST = 3;

  // Table windows
  localparam logic [APB_ADDR_W-1:0] SHD_BASE = 16'h4000;
  localparam logic [APB_ADDR_W-1:0] GAM_BASE = 16'h8000;
  localparam int unsigned SHD_CHANNEL_WORDS = 576;
  localparam int unsigned SHD_USED_WORDS = 545;
  localparam int unsigned GAM_WORDS = 512;
  localparam int unsigned GAM_BANKS = 2;
  localparam int unsigned GAM_BANK_WORDS = 256;

  // Table bank geometry
  localparam int unsigned SHD_WORD_W = $clog2(SHD_BANK_WORDS);
  localparam int unsigned GAM_WORD_W = $clog2(GAM_BANK_WORDS);
  localparam int unsigned SHD_BANK_W = $clog2(SHD_BANKS);
  localparam int unsigned GAM_BANK_W = $clog2(GAM_BANKS);
  localparam int unsigned SHD_DATA_W = 2 * SHD_GAIN_W;
  localparam int unsigned GAM_DATA_W = 2 * GAMMA_W;
  localparam int unsigned SHD_CODE_W = SHD_DATA_W + RAM_CHECK_W;
  localparam int unsigned GAM_CODE_W = GAM_DATA_W + RAM_CHECK_W;

  // Codeword widths of the injection targets
  localparam int unsigned INJ_TARGETS = 34;
  localparam int unsigned ELASTIC_CODE_W = 2 * RAW_W + 3 + EXP_W + RAM_CHECK_W;
  localparam int unsigned FRONTEND_CODE_W = 2 * LIN_W + RAM_CHECK_W;
  localparam int unsigned GREEN_CODE_W = 2 * PIX_W + RAM_CHECK_W;
  localparam int unsigned CDIFF1_CODE_W = 2 * CD_P1_PIX_W + RAM_CHECK_W;
  localparam int unsigned CDIFF2_CODE_W = 2 * CD_P2_PIX_W + RAM_CHECK_W;
  localparam int unsigned CHROMA_CODE_W = 2 * CHROMA_SUM_W + RAM_CHECK_W;
  localparam int unsigned DMA_CODE_W = AXI_DATA_W / 2 + RAM_CHECK_W;
  localparam int unsigned ZONE_CODE_W = 2 * STATS_SUM_W + RAM_CHECK_W;

  // DMA queue entries are defined by the DMA; keep these in step with its entry layouts
  localparam int unsigned DMA_BURST_ENTRY_W = DMA_WORD_ADDR_W + $clog2(DMA_MAX_BEATS) + 1;
  localparam int unsigned DMA_W_ORDER_ENTRY_W = 8;
  localparam int unsigned DMA_B_ORDER_ENTRY_W = 3;
  localparam int unsigned DMA_BURST_CODE_W = DMA_BURST_ENTRY_W + RAM_CHECK_W;
  localparam int unsigned DMA_W_ORDER_CODE_W = DMA_W_ORDER_ENTRY_W + RAM_CHECK_W;
  localparam int unsigned DMA_B_ORDER_CODE_W = DMA_B_ORDER_ENTRY_W + RAM_CHECK_W;
  localparam int unsigned HIST_PARITY_W = 2;
  localparam int unsigned HIST_CODE_W = STATS_SUM_W + HIST_PARITY_W;
  localparam int unsigned DMA_LEDGER_ENTRY_W = 12;
  localparam int unsigned DMA_LEDGER_CODE_W = DMA_LEDGER_ENTRY_W + RAM_CHECK_W;
  localparam int unsigned HIST_RAM_CODE_W = 2 * STATS_SUM_W + RAM_CHECK_W;
  localparam int unsigned STORE_CODE_W = STORE_DATA_W + RAM_CHECK_W;
  localparam int unsigned TONE_CODE_W = TONE_WORD_W + RAM_CHECK_W;

  // Noise filter stores, where a FIFO entry takes its flip in the low codeword of its beat
  localparam int unsigned TNR_ROWS_CODE_W = 4 * YUV_W + RAM_CHECK_W;
  localparam int unsigned TNR_CHROMA_CODE_W = 4 * YUV_W + TNR_MOTION_W + RAM_CHECK_W;
  localparam int unsigned TNR_FIFO_CODE_W = AXI_DATA_W / 2 + RAM_CHECK_W;

  // Counter upset targets and the widths of their counter copies
  localparam int unsigned INJ_FRAME_COUNTER_W = 32;
  localparam int unsigned INJ_LINE_COUNTER_W = HEIGHT_W;
  localparam logic [INJ_TARGET_W-1:0] INJ_FRAME_COUNTER_A = 8'd0;
  localparam logic [INJ_TARGET_W-1:0] INJ_FRAME_COUNTER_B = 8'd1;
  localparam logic [INJ_TARGET_W-1:0] INJ_LINE_COUNTER_A = 8'd2;
  localparam logic [INJ_TARGET_W-1:0] INJ_LINE_COUNTER_B = 8'd3;
  localparam logic [INJ_TARGET_W-1:0] INJ_EXP_COUNTER_A = 8'd4;
  localparam logic [INJ_TARGET_W-1:0] INJ_EXP_COUNTER_B = 8'd7;
  localparam logic [INJ_TARGET_W-1:0] INJ_EXP_COUNTER_END = 8'd10;

  // Unlisted targets take any bit
  function automatic int unsigned inj_code_width(logic [INJ_TARGET_W-1:0] target);
    case (target)
      INJ_WORKING: return REG_CODE_W;
      INJ_SHD_STAGING, INJ_SHD_ACTIVE: return SHD_CODE_W;
      INJ_GAM_STAGING, INJ_GAM_ACTIVE: return GAM_CODE_W;
      INJ_ELASTIC: return ELASTIC_CODE_W;
      INJ_FRONTEND_ROW: return FRONTEND_CODE_W;
      INJ_GREEN_ROW: return GREEN_CODE_W;
      INJ_CDIFF1_ROW: return CDIFF1_CODE_W;
      INJ_CDIFF2_ROW: return CDIFF2_CODE_W;
      INJ_CHROMA_ROW: return CHROMA_CODE_W;
      INJ_DMA_Y_FIFO, INJ_DMA_UV_FIFO, INJ_DMA_STATS: return DMA_CODE_W;
      INJ_STATS_BANK: return ZONE_CODE_W;
      INJ_DMA_Y_BURST, INJ_DMA_UV_BURST: return DMA_BURST_CODE_W;
      INJ_DMA_W_ORDER: return DMA_W_ORDER_CODE_W;
      INJ_DMA_B_ORDER: return DMA_B_ORDER_CODE_W;
      INJ_STATS_HIST: return HIST_CODE_W;
      INJ_DMA_LEDGER: return DMA_LEDGER_CODE_W;
      INJ_HIST_RAM: return HIST_RAM_CODE_W;
      INJ_STORE_BANK0, INJ_STORE_BANK1, INJ_STORE_BANK2, INJ_STORE_BANK3: return STORE_CODE_W;
      INJ_TONE_ROW0, INJ_TONE_ROW1, INJ_GRID_BANK0, INJ_GRID_BANK1: return TONE_CODE_W;
      INJ_TNR_ROWS: return TNR_ROWS_CODE_W;
      INJ_TNR_CHROMA: return TNR_CHROMA_CODE_W;
      INJ_TNR_Y_FIFO, INJ_TNR_UV_FIFO: return TNR_FIFO_CODE_W;
      default: return 256;
    endcase
  endfunction

  // Counter copies of a counter upset; other targets take any bit
  function automatic int unsigned inj_counter_width(logic [INJ_TARGET_W-1:0] target);
    case (target)
      INJ_FRAME_COUNTER_A, INJ_FRAME_COUNTER_B: return INJ_FRAME_COUNTER_W;
      INJ_LINE_COUNTER_A, INJ_LINE_COUNTER_B:   return INJ_LINE_COUNTER_W;
      default: begin
        if (target >= INJ_EXP_COUNTER_A && target < INJ_EXP_COUNTER_END) return INJ_LINE_COUNTER_W;
        return 256;
      end
    endcase
  endfunction

  // Byte offset of a configuration slot
  function automatic logic [APB_ADDR_W-1:0] slot_offset(int unsigned slot);
    if (slot < 3) return 16'h100 + 16'(4 * slot);
    if (slot < 35) return 16'h110 + 16'(4 * (slot - 3));
    if (slot < 40) return 16'h190 + 16'(4 * (slot - 35));
    if (slot < 43) return 16'h200 + 16'(4 * (slot - 40));
    if (slot < 47) return 16'h210 + 16'(4 * (slot - 43));
    if (slot < 79) return 16'h220 + 16'(4 * (slot - 47));
    if (slot < 83) return 16'h300 + 16'(4 * (slot - 79));
    if (slot < 87) return 16'h340 + 16'(4 * (slot - 83));
    if (slot < 100) return 16'h400 + 16'(4 * (slot - 87));
    if (slot < 102) return 16'h500 + 16'(4 * (slot - 100));
    if (slot < 117) return 16'h600 + 16'(4 * (slot - 102));
    if (slot < 121) return 16'h640 + 16'(4 * (slot - 117));
    if (slot < 128) return 16'h700 + 16'(4 * (slot - 121));
    if (slot < 142) return 16'h800 + 16'(4 * (slot - 128));
    if (slot < 193) return 16'h900 + 16'(4 * (slot - 142));
    return 16'hA00 + 16'(4 * (slot - 193));
  endfunction

  // Slot of a byte offset (constant use only)
  function automatic int unsigned slot_of(logic [APB_ADDR_W-1:0] offset);
    for (int unsigned slot = 0; slot < CFG_WORDS; slot++) begin
      if (slot_offset(slot) == offset) return slot;
    end
    return CFG_WORDS;
  endfunction

  // Stored bits of a slot
  function automatic logic [REG_W-1:0] slot_mask(int unsigned slot);
    logic [APB_ADDR_W-1:0] offset;
    offset = slot_offset(slot);
    if (offset >= 16'h110 && offset < 16'h190) return offset[2] ? 32'h000F_FFFF : 32'hFFFF_0FFF;
    if (offset >= 16'h220 && offset < 16'h2A0) return offset[2] ? 32'hFFFF_3FFF : 32'h000F_FFFF;
    if (offset >= 16'h190 && offset < 16'h1A0) return 32'h000F_FFFF;
    if (offset >= 16'h210 && offset < 16'h220) return 32'h0000_FFFF;
    if (offset >= 16'h400 && offset < 16'h424) return 32'h0000_FFFF;
    if (offset >= 16'h424 && offset < 16'h430) return 32'h0000_7FFF;
    if (offset >= 16'h820 && offset < 16'h838) return 32'h0FFF_0FFF;
    if (offset >= 16'h918 && offset < 16'h928) return 32'h003F_FFFF;
    if (offset >= 16'h928 && offset < 16'h938) return 32'hFFFF_FFFF;
    if (offset >= 16'h93C && offset < 16'h9C0) return 32'h0007_FFFF;
    if (offset >= 16'hA04 && offset < 16'hA4C) begin
      return (offset == 16'hA24 || offset == 16'hA48) ? 32'h0000_01FF : 32'h01FF_01FF;
    end
    case (offset)
      16'h100: return 32'h0FFF_0FFF;
      16'h104: return 32'h0000_0003;
      16'h108: return 32'h0000_0003;
      16'h1A0: return 32'h800F_FFFF;
      16'h200: return 32'h0000_0001;
      16'h204, 16'h208: return 32'hFFFF_00FF;
      16'h300, 16'h340: return 32'h0000_0FFF;
      16'h304, 16'h308, 16'h30C, 16'h344, 16'h348, 16'h34C: return 32'h000F_FFFF;
      16'h430: return 32'h0000_0003;
      16'h500: return 32'h0000_FFFF;
      16'h504: return 32'h0000_3FFF;
      16'h600, 16'h608, 16'h618, 16'h640, 16'h648: return 32'hFFFF_FFF0;
      16'h620: return 32'hFFFF_FFE0;
      16'h604, 16'h60C, 16'h61C, 16'h624, 16'h644, 16'h64C: return 32'h0000_00FF;
      16'h610, 16'h614: return 32'h0000_FFF0;
      16'h628: return 32'h0000_0007;
      16'h62C: return 32'h0000_FFFF;
      16'h630, 16'h634, 16'h638: return 32'hFFFF_FFFF;
      16'h700, 16'h718: return 32'h0000_0001;
      16'h704, 16'h708, 16'h70C: return 32'h00FF_FFFF;
      16'h710, 16'h714: return 32'h0000_FFFF;
      16'h800: return 32'h0000_0003;
      16'h804, 16'h810, 16'h818: return 32'h0FFF_0FFF;
      16'h808, 16'h80C, 16'h814, 16'h81C: return 32'h0001_FFFF;
      16'h900: return 32'h001F_01FF;
      16'h904: return 32'h00FF_FFFF;
      16'h908: return 32'hFFFF_FF3F;
      16'h90C: return 32'hFFFF_FF1F;
      16'h910: return 32'hFFFF_FFFF;
      16'h914: return 32'h7FFF_7FFF;
      16'h938: return 32'h0000_00FF;
      16'h9C0, 16'h9C4, 16'h9C8: return 32'hFFFF_FFFF;
      16'hA00: return 32'h0000_0073;
      default: return 32'h0;
    endcase
  endfunction

  // Reset value of a slot
  function automatic logic [REG_W-1:0] slot_reset(int unsigned slot);
    logic [APB_ADDR_W-1:0] offset;
    offset = slot_offset(slot);
    if (offset >= 16'h110 && offset < 16'h190) begin
      if (offset == 16'h110) return 32'h0100_0000;
      if (offset == 16'h114) return 32'h0;
      return offset[2] ? 32'h0000_0FFF : 32'h0100_0FFF;
    end
    if (offset >= 16'h220 && offset < 16'h2A0) begin
      if (offset == 16'h220) return 32'h0;
      if (offset == 16'h224) return 32'h0040_0000;
      return offset[2] ? 32'h0040_3FFF : 32'h000F_FFFF;
    end
    if (offset >= 16'h210 && offset < 16'h220) return 32'h0000_1000;
    if (offset >= 16'h918 && offset < 16'h928) return 32'h0017_8000;
    if (offset >= 16'h928 && offset < 16'h938) return 32'hFFFF_FFFF;
    if (offset >= 16'h93C && offset < 16'h9C0) return 32'd10240 * 32'(slot - slot_of(16'h93C));
    if (offset >= 16'hA04 && offset < 16'hA4C) begin
      return (offset == 16'hA24 || offset == 16'hA48) ? 32'h0000_0100 : 32'h0100_0100;
    end
    case (offset)
      16'h100: return 32'h0010_0040;
      16'h204, 16'h208: return 32'h8000_0002;
      16'h400, 16'h410, 16'h420: return 32'h0000_1000;
      16'h430: return 32'h0000_0002;
      16'h500: return 32'h0000_0101;
      16'h504: return 32'h0000_3FFF;
      16'h300: return 32'(GRN_RATIO_RESET);
      16'h304: return 32'(GRN_T1_RESET);
      16'h308: return 32'(GRN_T2_RESET);
      16'h30C: return 32'(GRN_DE_RESET);
      16'h340: return 32'(CD_RATIO_RESET);
      16'h344: return 32'(CD_T1_RESET);
      16'h348: return 32'(CD_T2_RESET);
      16'h34C: return 32'(CD_DE_RESET);
      16'h62C: return 32'h0000_FFFF;
      16'h708: return 32'h00FF_FFFF;
      16'h800: return 32'h0000_0001;
      16'h804: return 32'h0FFF_0FFF;
      16'h808, 16'h80C: return 32'h0000_0100;
      16'h810, 16'h818: return 32'h0C00_0800;
      16'h814, 16'h81C: return 32'h0000_0040;
      16'h900: return 32'h0010_0000;
      16'h904: return 32'h0040_4040;
      16'h908, 16'h90C: return 32'h2000_0401;
      16'h910: return 32'h2000_2000;
      16'h914: return 32'h4000_4000;
      16'h938: return 32'h0000_00FF;
      default: return 32'h0;
    endcase
  endfunction

  // Slots that the lock makes read-only
  function automatic logic slot_lockable(int unsigned slot);
    logic [APB_ADDR_W-1:0] offset;
    offset = slot_offset(slot);
    return offset == 16'h100 || (offset >= 16'h62C && offset <= 16'h638) ||
        (offset >= 16'h700 && offset <= 16'h718) || offset == 16'h800 ||
        (offset >= 16'h9C0 && offset <= 16'h9C8);
  endfunction

  // Lockable slots as a vector
  function automatic logic [CFG_WORDS-1:0] lockable_slots();
    logic [CFG_WORDS-1:0] slots;
    for (int unsigned slot = 0; slot < CFG_WORDS; slot++) begin
      slots[slot] = slot_lockable(slot);
    end
    return slots;
  endfunction

endpackage
