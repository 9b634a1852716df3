rtl/tnr/klt_tnr_pkg.sv
rtl/tnr/klt_tnr_if.sv
