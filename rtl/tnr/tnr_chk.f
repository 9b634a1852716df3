rtl/tnr/klt_tnr_chk.sv
rtl/tnr/klt_tnr_bind.sv
