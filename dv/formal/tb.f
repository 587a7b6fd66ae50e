rtl/oph_pkg.sv
rtl/oph_csr_pkg.sv
rtl/oph_ram_flops.sv
rtl/oph_slice_reg.sv
rtl/oph_slice_mux.sv
rtl/oph_ram_1r1w.sv
rtl/oph_ram_sp.sv
rtl/oph_signature.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_2048x39.sv
rtl/oph_fifo.sv
rtl/oph_merge.sv
rtl/oph_ingest.sv
rtl/oph_inflight.sv
rtl/oph_decide.sv
rtl/oph_rec.sv
rtl/oph_hist_bin.sv
rtl/oph_hist.sv
rtl/oph_csr_counter.sv
rtl/oph_csr_counters.sv
rtl/oph_csr_log.sv
rtl/oph_csr_logs.sv
rtl/oph_csr_bus.sv
rtl/oph_csr_control.sv
rtl/oph_csr_decision.sv
rtl/oph_csr_scrub.sv
rtl/oph_csr_limit.sv
rtl/oph_csr_ch2.sv
rtl/oph_csr.sv
rtl/oph_crc32.sv
rtl/oph_load_image.sv
rtl/oph_load.sv
rtl/oph_lane.sv
rtl/oph_leaf.sv
dv/formal/oph_formal_storage.sv
dv/formal/oph_formal_fifo.sv
dv/formal/oph_formal_merge.sv
dv/formal/oph_formal_ingest.sv
dv/formal/oph_formal_decide.sv
dv/formal/oph_formal_rec.sv
dv/formal/oph_formal_csr.sv
dv/formal/oph_formal_load.sv
dv/formal/oph_formal_inflight.sv
dv/formal/oph_formal_banks.sv
dv/formal/oph_formal_writeback.sv
dv/formal/oph_formal_hist.sv
dv/formal/oph_tb_formal.sv
