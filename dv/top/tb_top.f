-f rtl/snf.f
+incdir+dv/top
dv/top/tb_top_pkg.sv
dv/top/tb_sample_if.sv
dv/top/tb_apb_if.sv
dv/top/tb_axis_if.sv
dv/top/tb_top.sv
dv/top/tb_bank_probe.sv
dv/top/tb_fine_probe.sv
dv/top/tb_handoff_probe.sv
dv/top/tb_fll_probe.sv
dv/top/tb_burst_probe.sv
dv/top/tb_stamp_probe.sv
dv/top/tb_acq_probe.sv
