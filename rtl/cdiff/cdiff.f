rtl/cdiff/klt_cdiff_estimate.sv
rtl/cdiff/klt_cdiff_window1.sv
rtl/cdiff/klt_cdiff_pass1.sv
rtl/cdiff/klt_cdiff_window2.sv
rtl/cdiff/klt_cdiff_pass2.sv
rtl/cdiff/klt_cdiff.sv
