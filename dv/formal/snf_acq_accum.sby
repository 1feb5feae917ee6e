[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top snf_acq_accum snf_pkg.sv snf_ram_sp_blackbox.sv snf_acq_accum.sv snf_acq_accum_props.sv
prep -top snf_acq_accum
setundef -undriven -anyseq

[files]
../../rtl/snf_pkg.sv
snf_ram_sp_blackbox.sv
../../rtl/snf_acq_accum.sv
snf_acq_accum_props.sv
