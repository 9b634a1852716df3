// Fault and corrected-error report from a unit to the collector

interface klt_fault_if;
  import klt_pkg::*;

  logic [ CORR_W-1:0] corrected;
  logic [FAULT_W-1:0] fault;

  modport src(output corrected, output fault);
  modport col(input corrected, input fault);
endinterface
