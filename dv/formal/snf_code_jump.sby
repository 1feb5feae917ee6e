[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top snf_code_jump snf_pkg.sv snf_code_jump.sv snf_code_jump_props.sv
prep -top snf_code_jump
setundef -undriven -anyseq

[files]
../../rtl/snf_pkg.sv
../../rtl/snf_code_jump.sv
snf_code_jump_props.sv
