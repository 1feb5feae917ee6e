rtl/snf_pkg.sv
rtl/snf_farrow.sv
rtl/snf_interp.sv
rtl/snf_finger_disc.sv
rtl/snf_finger_power.sv
rtl/snf_finger_lock.sv
rtl/snf_finger_loop.sv
rtl/snf_finger_weight.sv
rtl/snf_finger.sv
dv/unit/tb_interp_finger.sv
