// Elastic buffer probe for the netlist

module klt_gate_ingress_probe;

  // Leave the occupancy unknown, because the flat netlist keeps no ingress
  // scope to sample. The harness then reports the peak as not measured.
  logic [10:0] held;

endmodule
