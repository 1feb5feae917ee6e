rtl/snf_pkg.sv
rtl/snf_ram_1r1w.sv
rtl/snf_cordic.sv
rtl/snf_symbol_norm.sv
rtl/snf_symbol_fine.sv
rtl/snf_symbol_hyp_finger.sv
rtl/snf_symbol_hyp.sv
rtl/snf_symbol_finger.sv
rtl/snf_symbol_weight.sv
rtl/snf_symbol_agree.sv
rtl/snf_symbol_deskew.sv
rtl/snf_symbol_decide.sv
rtl/snf_symbol_timing.sv
rtl/snf_symbol_bank_dir.sv
rtl/snf_symbol_bank.sv
rtl/snf_symbol.sv
dv/unit/tb_symbol.sv
