rtl/ingress/klt_ingress_gen.sv
rtl/ingress/klt_ingress.sv
