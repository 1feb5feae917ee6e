rtl/snf_pkg.sv
rtl/snf_regs.sv
dv/unit/tb_regs.sv
dv/formal/snf_regs_props.sv
