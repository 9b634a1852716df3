rtl/tnr/klt_tnr_fetch_chk.sv
rtl/tnr/klt_tnr_fetch_bind.sv
