-f rtl/rsl_uci_enc.f
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
dv/unit/uci/tb_uci_pay_mem.sv
dv/unit/uci/tb_uci_sink.sv
dv/unit/uci/tb_uci_done_check.sv
dv/unit/uci/tb_uci_enc.sv
