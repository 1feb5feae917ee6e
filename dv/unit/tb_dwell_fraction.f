rtl/snf_pkg.sv
rtl/snf_dwell_fraction.sv
dv/unit/tb_dwell_fraction.sv
