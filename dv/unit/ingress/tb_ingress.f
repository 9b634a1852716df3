rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_pix_if.sv
rtl/common/klt_exp_if.sv
rtl/common/klt_fault_if.sv
rtl/common/klt_frame_if.sv
rtl/common/klt_seq_if.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
rtl/common/klt_ram_1r1w.sv
-f rtl/common/models/models.f
rtl/common/klt_ram_sp.sv
rtl/common/klt_fifo_pair.sv
rtl/common/klt_fifo.sv
rtl/common/klt_inj_mask.sv
rtl/ingress/klt_ingress_gen.sv
rtl/ingress/klt_ingress.sv
dv/unit/ingress/tb_ingress.sv
rtl/ingress/klt_ingress_chk.sv
rtl/ingress/klt_ingress_bind.sv
