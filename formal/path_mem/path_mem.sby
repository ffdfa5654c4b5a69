[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS --unroll-limit 1000000 --top path_mem_formal rsl_pkg.sv rsl_path_mem.sv path_mem_formal.sv
prep -top path_mem_formal

[files]
../../rtl/rsl_pkg.sv
../../rtl/rsl_path_mem.sv
path_mem_formal.sv
