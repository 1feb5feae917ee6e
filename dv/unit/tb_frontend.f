rtl/snf_pkg.sv
rtl/snf_frontend_sincos.sv
rtl/snf_frontend_dc.sv
rtl/snf_frontend_agc.sv
rtl/snf_frontend_nco.sv
rtl/snf_frontend_mixer.sv
rtl/snf_frontend_rrc.sv
rtl/snf_frontend.sv
dv/unit/tb_frontend.sv
