rtl/rsl_pkg.sv
rtl/rsl_metric_sort.sv
formal/sort/sort_reference.sv
formal/sort/sort_formal.sv
formal/sort/sort_select_formal.sv
dv/unit/sort/tb_sort_chain.sv
