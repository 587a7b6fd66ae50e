-f rtl/oph.f
-f rtl/macros.f
dv/hist/oph_tb_hist.sv
