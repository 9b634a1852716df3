-f rtl/klt_isp_sim.f
-f rtl/klt_isp_chk.f
dv/tb/klt_tb_pkg.sv
dv/tb/klt_tb_sensor.sv
dv/tb/klt_tb_axi_mem.sv
dv/tb/klt_tb_apb_host.sv
dv/tb/klt_tb_safety_mon.sv
dv/tb/klt_tb_scoreboard.sv
dv/tb/klt_tb_harness.sv
dv/fault/klt_tnr_fault_tb.sv
