// Probes bound into the netlist

bind klt_isp klt_gate_ingress_probe u_ingress ();
