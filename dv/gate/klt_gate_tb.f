rtl/common/klt_pkg.sv
-v ${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_AO_RVT_TT_201020.v
-v ${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_INVBUF_RVT_TT_201020.v
-v ${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_OA_RVT_TT_201020.v
-v ${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
-v ${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
-v ${FLOW_HOME}/platforms/asap7/verilog/stdcell/empty.v
-f rtl/common/models/models.f
build/synth/klt_isp.v
dv/gate/klt_gate_ingress_probe.sv
dv/gate/klt_gate_bind.sv
dv/tb/klt_tb_pkg.sv
dv/tb/klt_tb_sensor.sv
dv/tb/klt_tb_axi_mem.sv
dv/tb/klt_tb_apb_host.sv
dv/tb/klt_tb_safety_mon.sv
dv/tb/klt_tb_scoreboard.sv
dv/tb/klt_tb_harness.sv
dv/top/klt_top_tb.sv
dv/gate/klt_gate_reset_tb.sv
