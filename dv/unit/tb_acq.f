// tb_acq: the acquisition engine alone with a model of its reference port
rtl/snf_pkg.sv
rtl/snf_ram_sp.sv
rtl/snf_acq_ref.sv
rtl/snf_acq_filter.sv
rtl/snf_acq_fft.sv
rtl/snf_acq_accum.sv
rtl/snf_acq_peaks.sv
rtl/snf_acq_seq.sv
rtl/snf_acq.sv
dv/unit/tb_acq.sv
dv/formal/snf_acq_accum_props.sv
