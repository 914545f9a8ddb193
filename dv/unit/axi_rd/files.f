rtl/hs_pkg.sv
rtl/hs_axi_rd.sv
dv/unit/axi_rd/tb_axi_rd.sv
