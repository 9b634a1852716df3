rtl/stats/klt_stats_hist.sv
rtl/stats/klt_stats_zone.sv
rtl/stats/klt_stats.sv
