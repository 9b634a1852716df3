rtl/frontend/klt_frontend.sv
