rtl/snf_pkg.sv
rtl/snf_dwell_add.sv
rtl/snf_dwell_detect.sv
rtl/snf_dwell_handoff.sv
rtl/snf_dwell_fraction.sv
rtl/snf_dwell_bias.sv
rtl/snf_dwell_refine.sv
rtl/snf_dwell_fence.sv
rtl/snf_dwell_watch.sv
rtl/snf_dwell_path.sv
rtl/snf_dwell_aim.sv
rtl/snf_dwell_compare.sv
rtl/snf_dwell_runs.sv
rtl/snf_dwell_slew.sv
rtl/snf_dwell_span.sv
rtl/snf_dwell_verify.sv
rtl/snf_dwell_fingers.sv
rtl/snf_dwell.sv
dv/unit/tb_dwell.sv
