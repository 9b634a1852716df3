// Elastic buffer probe for the netlist

module klt_gate_ingress_probe;

  // The flat netlist keeps no ingress scope for the harness to sample, so the
  // occupancy stays unknown here and the harness reports a peak of 0
  logic [10:0] held;

endmodule
