rtl/safety/klt_safety.sv
