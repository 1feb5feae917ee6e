rtl/snf_pkg.sv
rtl/snf_ram_sp.sv
rtl/snf_ram_1r1w.sv
rtl/snf_top.sv
