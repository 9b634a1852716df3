rtl/common/models/fakeram7_2048x39.sv
rtl/common/models/fakeregfile_128x64.sv
-f rtl/klt_isp.f
