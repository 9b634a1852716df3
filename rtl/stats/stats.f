rtl/stats/klt_stats.sv
