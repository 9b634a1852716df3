// Noise filter definitions

package klt_tnr_pkg;

  localparam int unsigned TNR_ENTRIES = 17;
  localparam int unsigned TNR_K_W = 9;
  localparam int unsigned TNR_K_ONE = 256;
  localparam int unsigned TNR_MOTION_W = 14;
  localparam int unsigned TNR_SHIFT_W = 3;
  localparam int unsigned TNR_FIFO_DEPTH = 1024;
  localparam int unsigned TNR_MAX_OUTSTANDING = 16;
  localparam int unsigned TNR_MAX_BEATS = 16;

  typedef struct packed {
    logic                                enable;
    logic                                chroma_enable;
    logic [TNR_SHIFT_W-1:0]              shift;
    logic [TNR_ENTRIES-1:0][TNR_K_W-1:0] luma_table;
    logic [TNR_ENTRIES-1:0][TNR_K_W-1:0] chroma_table;
  } tnr_cfg_t;

endpackage
