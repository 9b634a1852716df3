// Frame descriptors and per-frame records between the sequencer and the DMA

interface klt_desc_if;
  import klt_pkg::*;

  // Descriptor queued at the grant
  logic                         desc_valid;
  logic                         desc_ready;
  logic [            TAG_W-1:0] desc_tag;
  logic [                 31:0] desc_frame;
  logic                         desc_test;
  logic                         desc_test_second;

  // Frame abort by tag
  logic                         abort;
  logic [            TAG_W-1:0] abort_tag;

  // Record captured at the end of the frame in the pipeline
  logic                         status_valid;
  logic                         status_ready;
  logic [            TAG_W-1:0] status_tag;
  logic [                 31:0] status_corrected;
  logic [          FAULT_W-1:0] status_faults;
  logic                         status_aborted;
  logic                         status_grid_valid;
  logic [TONE_GRID_FRAME_W-1:0] status_grid_frame;
  logic                         status_ref_used;
  logic                         status_ref_failed;
  logic                         status_read_error;

  // Record written and its response collected
  logic                         done;
  logic [            TAG_W-1:0] done_tag;
  logic                         done_aborted;
  logic                         bus_error;
  logic [            TAG_W-1:0] error_tag;
  logic                         idle;

  modport ctrl(
      output desc_valid,
      output desc_tag,
      output desc_frame,
      output desc_test,
      output desc_test_second,
      output abort,
      output abort_tag,
      output status_valid,
      output status_tag,
      output status_corrected,
      output status_faults,
      output status_aborted,
      output status_grid_valid,
      output status_grid_frame,
      output status_ref_used,
      output status_ref_failed,
      output status_read_error,
      input desc_ready,
      input status_ready,
      input done,
      input done_tag,
      input done_aborted,
      input bus_error,
      input error_tag,
      input idle
  );
  modport dma(
      input desc_valid,
      input desc_tag,
      input desc_frame,
      input desc_test,
      input desc_test_second,
      input abort,
      input abort_tag,
      input status_valid,
      input status_tag,
      input status_corrected,
      input status_faults,
      input status_aborted,
      input status_grid_valid,
      input status_grid_frame,
      input status_ref_used,
      input status_ref_failed,
      input status_read_error,
      output desc_ready,
      output status_ready,
      output done,
      output done_tag,
      output done_aborted,
      output bus_error,
      output error_tag,
      output idle
  );
endinterface
