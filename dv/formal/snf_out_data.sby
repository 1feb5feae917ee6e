[options]
mode bmc
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top snf_out snf_pkg.sv snf_ram_1r1w.sv snf_out_axis.sv snf_out_desc.sv snf_out_write.sv snf_out_read.sv snf_out.sv snf_out_data_props.sv
prep -top snf_out
setundef -undriven -anyseq

[files]
snf_pkg.sv ../../build/formal/snf_pkg_fifo16.sv
../../rtl/snf_ram_1r1w.sv
../../rtl/snf_out_axis.sv
../../rtl/snf_out_desc.sv
../../rtl/snf_out_write.sv
../../rtl/snf_out_read.sv
../../rtl/snf_out.sv
snf_out_data_props.sv
