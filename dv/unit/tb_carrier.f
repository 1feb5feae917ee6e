rtl/snf_pkg.sv
rtl/snf_cordic.sv
rtl/snf_carrier_fll.sv
rtl/snf_carrier_afc.sv
rtl/snf_carrier.sv
dv/unit/tb_carrier.sv
