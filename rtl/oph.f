rtl/oph_pkg.sv
rtl/oph_csr_pkg.sv
rtl/oph_ram_flops.sv
rtl/oph_slice_reg.sv
rtl/oph_slice_mux.sv
rtl/oph_ram_sp.sv
rtl/oph_ram_1r1w.sv
rtl/oph_fifo.sv
rtl/oph_signature.sv
rtl/oph_crc32.sv
rtl/oph_distribute.sv
rtl/oph_any.sv
rtl/oph_lowest.sv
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
rtl/oph_ingest.sv
rtl/oph_pair.sv
rtl/oph_inflight.sv
rtl/oph_fbuf.sv
rtl/oph_lane.sv
rtl/oph_leaf.sv
rtl/oph_reduce.sv
rtl/oph_scrub.sv
rtl/oph_readback.sv
rtl/oph_collect.sv
rtl/oph_engine.sv
rtl/oph_merge.sv
rtl/oph_decide.sv
rtl/oph_limit.sv
rtl/oph_rec.sv
rtl/oph_hist.sv
rtl/oph_hist_bin.sv
rtl/oph_load_image.sv
rtl/oph_load.sv
rtl/oph_csr.sv
rtl/oph_top.sv
