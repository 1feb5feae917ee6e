rtl/snf_pkg.sv
rtl/snf_ram_1r1w.sv
rtl/snf_code_gen.sv
rtl/snf_code_jump.sv
rtl/snf_code.sv
dv/unit/tb_code.sv
dv/formal/snf_code_jump_props.sv
