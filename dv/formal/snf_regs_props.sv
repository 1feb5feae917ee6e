// Register update properties

module snf_regs_props
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic o_pready,
    input logic pending,
    input logic boundary,
    input logic cancel,
    input logic shadow_write,
    input cfg_t shadow,
    input cfg_t active
);

  // Previous cycle
  logic run_r;
  logic pending_r;
  logic apply_r;
  cfg_t shadow_r;
  cfg_t active_r;

  always_ff @(posedge i_clk) begin
    run_r     <= i_rst_n;
    pending_r <= pending;
    apply_r   <= pending && boundary && !cancel;
    shadow_r  <= shadow;
    active_r  <= active;
  end

`ifdef FORMAL
  // Start in reset
  logic init = 1'b1;

  always_ff @(posedge i_clk) init <= 1'b0;

  always_comb if (init) assume (!i_rst_n);

  // Shadow set frozen while an update is pending, shadow writes included
  f_shadow_frozen :
  assert property (@(posedge i_clk) !(i_rst_n && run_r && pending_r && shadow != shadow_r));

  // Active set moves only after a boundary or a disabled-channel apply
  f_active_on_apply :
  assert property (@(posedge i_clk) !(i_rst_n && run_r && !apply_r && active != active_r));

  f_pready_reset :
  assert property (@(posedge i_clk) !(!i_rst_n && o_pready));
`else
  a_shadow_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending && shadow_write |=> shadow == $past(
      shadow
  ))
  else $error("snf_regs_props: shadow write while an update is pending");

  a_shadow_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_r && pending_r |-> shadow == shadow_r)
  else $error("snf_regs_props: shadow set changed while an update is pending");

  a_active_on_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r && active != active_r |-> apply_r)
  else $error("snf_regs_props: active set changed without an apply");

  a_pready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready)
  else $error("snf_regs_props: PREADY high in reset");
`endif

endmodule

bind snf_regs snf_regs_props u_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .o_pready    (o_pready),
    .pending     (pending_r),
    .boundary    (boundary),
    .cancel      (cancel),
    .shadow_write(write_access && kind == KIND_SHADOW),
    .shadow      (shadow_r),
    .active      (active_r)
);
