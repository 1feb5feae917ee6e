rtl/snf_pkg.sv
rtl/snf_ram_1r1w.sv
rtl/snf_out_axis.sv
rtl/snf_out_desc.sv
rtl/snf_out_write.sv
rtl/snf_out_read.sv
rtl/snf_out.sv
dv/unit/tb_out.sv
dv/formal/snf_out_axis_props.sv
dv/formal/snf_out_props.sv
dv/formal/snf_out_data_props.sv
