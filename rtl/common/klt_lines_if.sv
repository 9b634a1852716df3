// Exposure line counters of the merge unit, watched by the safety manager

interface klt_lines_if;
  import klt_pkg::*;

  logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] lines;

  modport src(output lines);
  modport mon(input lines);
endinterface
