module nv_hdr_err_fault_check (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_element_state,
  input logic i_trunc,
  input logic i_overflow,
  input logic i_ps_fail,
  input logic i_slice_fail
);

  // a registered fault is held for one cycle only, so nv_hdr_ctl must stand in an element state to act on it
  property p_fault_acted_on;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_trunc || i_overflow || i_ps_fail || i_slice_fail) |-> i_element_state;
  endproperty
  assert property (p_fault_acted_on)
  else $error("nv_hdr_err: a registered fault (trunc %0b overflow %0b ps %0b slice %0b) outside an element state",
              $sampled(i_trunc), $sampled(i_overflow), $sampled(i_ps_fail), $sampled(i_slice_fail));

endmodule

bind nv_hdr_err nv_hdr_err_fault_check u_fault_check (
  .i_clk(i_clk),
  .i_rst_n(i_rst_n),
  .i_element_state(i_element_state),
  .i_trunc(ev_trunc_r),
  .i_overflow(ev_overflow_r),
  .i_ps_fail(ev_ps_fail_r),
  .i_slice_fail(ev_slice_fail_r)
);

module nv_hdr_ps_done_check (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_vps_done,
  input logic i_vps_fault,
  input logic i_sps_done,
  input logic i_sps_fault,
  input logic i_pps_done,
  input logic i_pps_fault
);

  // nv_hdr_ps moves on at a parser's done even with a fault in the same cycle, and waits for the abort only
  // when the fault comes alone
  property p_done_alone;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(i_vps_done && i_vps_fault) && !(i_sps_done && i_sps_fault) && !(i_pps_done && i_pps_fault);
  endproperty
  assert property (p_done_alone)
  else $error("nv_hdr_ps: a parser's done and a fault in the same cycle");

endmodule

bind nv_hdr_ps nv_hdr_ps_done_check u_done_check (
  .i_clk(i_clk),
  .i_rst_n(i_rst_n),
  .i_vps_done(vps_done),
  .i_vps_fault(vps_fail || ptl_fail || hrd_fail),
  .i_sps_done(sps_done),
  .i_sps_fault(sps_fail),
  .i_pps_done(pps_done),
  .i_pps_fault(pps_fail || scaling_fail)
);
