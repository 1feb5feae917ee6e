rtl/snf_pkg.sv
rtl/snf_cordic.sv
dv/unit/tb_cordic.sv
