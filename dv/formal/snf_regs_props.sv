// Register update properties

module snf_regs_props
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_psel,
    input logic i_penable,
    input logic i_pwrite,
    input logic o_pready,
    input logic o_pslverr,
    input logic [APB_DATA_W-1:0] o_prdata,
    input logic pending,
    input logic boundary,
    input logic cancel,
    input logic shadow_write,
    input cfg_t shadow,
    input cfg_t active
);

  // Previous cycle
  logic run_r;
  logic setup_r;
  logic read_wait_r;
  logic pending_r;
  logic apply_r;
  cfg_t shadow_r;
  cfg_t active_r;

  always_ff @(posedge i_clk) begin
    run_r       <= i_rst_n;
    setup_r     <= i_psel && !i_penable;
    read_wait_r <= i_rst_n && i_psel && i_penable && !i_pwrite && !o_pready;
    pending_r   <= pending;
    apply_r     <= pending && boundary && !cancel;
    shadow_r    <= shadow;
    active_r    <= active;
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

  // Read waits in its first access cycle only
  f_read_wait :
  assert property (@(posedge i_clk) !(setup_r && i_psel && i_penable && !i_pwrite && o_pready));

  f_read_ready :
  assert property (@(posedge i_clk) !(i_rst_n && read_wait_r && !o_pready));

  // Error only with ready, read data only in the cycle after a wait
  f_error_with_ready :
  assert property (@(posedge i_clk) !(o_pslverr && !o_pready));

  f_data_after_wait :
  assert property (@(posedge i_clk) !(!init && run_r && o_prdata != '0 && !read_wait_r));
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
    .i_psel      (i_psel),
    .i_penable   (i_penable),
    .i_pwrite    (i_pwrite),
    .o_pready    (o_pready),
    .o_pslverr   (o_pslverr),
    .o_prdata    (o_prdata),
    .pending     (pending_r),
    .boundary    (boundary),
    .cancel      (cancel),
    .shadow_write(write_access && kind == KIND_SHADOW),
    .shadow      (shadow_r),
    .active      (active_r)
);
