[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top node_formal rsl_pkg.sv rsl_sc_node.sv node_formal.sv
prep -top node_formal

[files]
../../rtl/rsl_pkg.sv
../../rtl/rsl_sc_node.sv
node_formal.sv
