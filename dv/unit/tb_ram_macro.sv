// tb_ram on the wrappers' SYNTHESIS branches: see tb_ram_macro.f.
module tb_ram_macro;
  tb_ram u_tb ();
endmodule
