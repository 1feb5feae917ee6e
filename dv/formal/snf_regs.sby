[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top snf_regs snf_pkg.sv snf_regs.sv snf_regs_props.sv
prep -top snf_regs
setundef -undriven -anyseq

[files]
../../rtl/snf_pkg.sv
../../rtl/snf_regs.sv
snf_regs_props.sv
