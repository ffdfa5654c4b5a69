rtl/rsl_pkg.sv
rtl/rsl_seq_pkg.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/rsl_seq_uci_queue.sv
rtl/rsl_ram_1r1w.sv
rtl/rsl_fifo.sv
rtl/rsl_seq_oldest.sv
rtl/rsl_seq_dedup.sv
rtl/rsl_seq_ready.sv
rtl/rsl_seq_merge.sv
rtl/rsl_seq_complete.sv
rtl/rsl_seq_check.sv
rtl/rsl_seq_hist.sv
rtl/rsl_seq_dispatch.sv
rtl/rsl_seq_table.sv
rtl/rsl_slot_seq.sv
rtl/rsl_result_writer.sv
dv/unit/seq/tb_seq.sv
