rtl/tnr/klt_tnr_fetch_cut.sv
rtl/tnr/klt_tnr_fetch_ledger.sv
rtl/tnr/klt_tnr_fetch_unpack.sv
rtl/tnr/klt_tnr_fetch.sv
