rtl/color/klt_color_gamma.sv
rtl/color/klt_color.sv
