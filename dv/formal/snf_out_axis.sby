[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top snf_out_axis snf_pkg.sv snf_out_axis.sv snf_out_axis_props.sv
prep -top snf_out_axis
setundef -undriven -anyseq

[files]
../../rtl/snf_pkg.sv
../../rtl/snf_out_axis.sv
snf_out_axis_props.sv
