// tb_ram_macro: tb_ram on the wrappers' SYNTHESIS branches (ASAP7 macros, with
// the bench's own models of them: the platform ships none), to check the glue
// logic (banking, read select, output hold). Wrapper assertions are off here.
+define+SYNTHESIS
dv/unit/snf_asap7_macro_models.sv
rtl/snf_ram_sp.sv
rtl/snf_ram_1r1w.sv
dv/unit/tb_ram.sv
dv/unit/tb_ram_macro.sv
