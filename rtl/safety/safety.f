rtl/safety/klt_safety_ref.sv
rtl/safety/klt_safety.sv
