rtl/hs_pkg.sv
rtl/hs_first_one.sv
rtl/hs_shootdown.sv
dv/unit/shootdown/tb_shootdown.sv
