rtl/rsl_pkg.sv
rtl/rsl_host_regs.sv
rtl/rsl_host_job_reader.sv
rtl/rsl_host_res_writer.sv
rtl/rsl_host.sv
