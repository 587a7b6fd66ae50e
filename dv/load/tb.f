rtl/oph_pkg.sv
rtl/oph_csr_pkg.sv
rtl/oph_crc32.sv
rtl/oph_load.sv
rtl/oph_csr_counter.sv
rtl/oph_csr_counters.sv
rtl/oph_csr_log.sv
rtl/oph_csr_logs.sv
rtl/oph_csr_bus.sv
rtl/oph_csr_control.sv
rtl/oph_csr_decision.sv
rtl/oph_csr_scrub.sv
rtl/oph_csr.sv
dv/load/oph_tb_load_dram.sv
dv/load/oph_tb_load_engine.sv
dv/load/oph_tb_load.sv
-f dv/cover/load.f
