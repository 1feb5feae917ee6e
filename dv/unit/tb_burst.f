rtl/snf_pkg.sv
rtl/snf_ram_1r1w.sv
rtl/snf_burst_uw.sv
rtl/snf_burst_log2.sv
rtl/snf_burst_snr.sv
rtl/snf_burst_stamp.sv
rtl/snf_burst.sv
dv/unit/tb_burst.sv
