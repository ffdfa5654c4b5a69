rtl/rsl_pkg.sv
rtl/rsl_metric_sort.sv
