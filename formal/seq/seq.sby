[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 30

[engines]
bmc: abc bmc3
# Yices reaches the last cover in about a minute, Bitwuzla timed out at ten
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top seq_formal rsl_pkg.sv rsl_seq_pkg.sv uci_queue_model.sv request_store_model.sv rsl_seq_oldest.sv rsl_seq_dedup.sv rsl_seq_ready.sv rsl_seq_merge.sv rsl_seq_complete.sv rsl_seq_hist.sv rsl_seq_dispatch.sv rsl_seq_table.sv rsl_seq_check.sv rsl_slot_seq.sv seq_formal.sv
prep -top seq_formal

[files]
../../rtl/rsl_pkg.sv
../../rtl/rsl_seq_pkg.sv
uci_queue_model.sv
request_store_model.sv
../../rtl/rsl_seq_oldest.sv
../../rtl/rsl_seq_dedup.sv
../../rtl/rsl_seq_ready.sv
../../rtl/rsl_seq_merge.sv
../../rtl/rsl_seq_complete.sv
../../rtl/rsl_seq_hist.sv
../../rtl/rsl_seq_dispatch.sv
../../rtl/rsl_seq_table.sv
../../rtl/rsl_seq_check.sv
../../rtl/rsl_slot_seq.sv
seq_formal.sv
