// Grants and grid lineage between the sequencer and the tone unit

interface klt_tone_if;
  import klt_pkg::*;

  // Sequencer events
  logic                         grant;
  logic [                 31:0] frame_count;
  logic                         start;
  logic                         in_flight;
  logic                         test_start;
  logic                         test_end;

  // Grid that maps the current frame
  logic                         grid_valid;
  logic [TONE_GRID_FRAME_W-1:0] grid_frame;

  modport seq(
      output grant,
      output frame_count,
      output start,
      output in_flight,
      output test_start,
      output test_end,
      input grid_valid,
      input grid_frame
  );
  modport unit(
      input grant,
      input frame_count,
      input start,
      input in_flight,
      input test_start,
      input test_end,
      output grid_valid,
      output grid_frame
  );
endinterface
