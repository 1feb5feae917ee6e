rtl/snf_pkg.sv
rtl/snf_farrow.sv
rtl/snf_interp.sv
dv/unit/tb_interp_queue.sv
