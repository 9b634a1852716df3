rtl/shading/klt_shading_grid.sv
rtl/shading/klt_shading_rows.sv
rtl/shading/klt_shading.sv
