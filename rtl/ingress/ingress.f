rtl/ingress/klt_ingress.sv
