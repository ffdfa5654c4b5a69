[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
# Each task stops after ten minutes, far above the minute or two either takes here
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top crc_alive_formal rsl_pkg.sv rsl_polar_pkg.sv rsl_crc_et_queue.sv rsl_crc_et.sv crc_alive_formal.sv
prep -top crc_alive_formal

[files]
../../rtl/rsl_pkg.sv
../../rtl/rsl_polar_pkg.sv
../../rtl/rsl_crc_et_queue.sv
../../rtl/rsl_crc_et.sv
crc_alive_formal.sv
