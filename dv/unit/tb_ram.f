// tb_ram: the RAM wrappers' behavioural models (no SYNTHESIS).
rtl/snf_ram_sp.sv
rtl/snf_ram_1r1w.sv
dv/unit/tb_ram.sv
