rtl/green/klt_green_interp.sv
rtl/green/klt_green.sv
