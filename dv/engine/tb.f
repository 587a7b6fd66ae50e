rtl/oph_pkg.sv
rtl/oph_ram_flops.sv
rtl/oph_slice_reg.sv
rtl/oph_slice_mux.sv
rtl/oph_ram_sp.sv
rtl/oph_fifo.sv
rtl/oph_signature.sv
rtl/oph_distribute.sv
rtl/oph_lowest.sv
rtl/oph_any.sv
rtl/oph_fbuf.sv
rtl/oph_lane.sv
rtl/oph_leaf.sv
rtl/oph_reduce.sv
rtl/oph_scrub.sv
rtl/oph_readback.sv
rtl/oph_collect.sv
rtl/oph_engine.sv
-f rtl/macros.f
dv/engine/oph_tb_engine_pkg.sv
dv/engine/oph_tb_engine.sv
-f dv/cover/engine.f
