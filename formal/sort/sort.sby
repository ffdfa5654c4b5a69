[tasks]
prove
cover
select_prove
select_cover
select_full
limit_prove
limit_cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 6
# k-induction at depth 3. At depth 6 the base case took over a minute a step
# from step 3 on, while the induction closed in about half a minute.
select_prove: mode prove
select_prove: depth 3
select_cover: mode cover
select_cover: depth 12
# The select alone at the engine's size
select_full: mode prove
select_full: depth 3
# The list limit on its own, so that the other tasks keep their cost
limit_prove: mode prove
limit_prove: depth 3
limit_cover: mode cover
limit_cover: depth 6

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS --top sort_formal rsl_pkg.sv rsl_metric_sort.sv sort_reference.sv sort_formal.sv
prove: prep -top sort_formal
cover: read_slang -D SYNTHESIS --top sort_formal rsl_pkg.sv rsl_metric_sort.sv sort_reference.sv sort_formal.sv
cover: prep -top sort_formal
select_prove: read_slang -D SYNTHESIS -D FORMAL --top sort_select_formal rsl_pkg.sv rsl_metric_sort.sv sort_reference.sv sort_select_formal.sv
select_prove: prep -top sort_select_formal
select_cover: read_slang -D SYNTHESIS -D FORMAL --top sort_select_formal rsl_pkg.sv rsl_metric_sort.sv sort_reference.sv sort_select_formal.sv
select_cover: prep -top sort_select_formal
select_full: read_slang -D SYNTHESIS -D FORMAL -G LIST_SIZE=8 -G PM_W=10 -G COST_W=10 --top sort_select_formal rsl_pkg.sv rsl_metric_sort.sv sort_reference.sv sort_select_formal.sv
select_full: prep -top sort_select_formal
limit_prove: read_slang -D SYNTHESIS -G LIMIT=1 --top sort_formal rsl_pkg.sv rsl_metric_sort.sv sort_reference.sv sort_formal.sv
limit_prove: prep -top sort_formal
limit_cover: read_slang -D SYNTHESIS -G LIMIT=1 --top sort_formal rsl_pkg.sv rsl_metric_sort.sv sort_reference.sv sort_formal.sv
limit_cover: prep -top sort_formal

[files]
../../rtl/rsl_pkg.sv
../../rtl/rsl_metric_sort.sv
sort_reference.sv
sort_formal.sv
sort_select_formal.sv
