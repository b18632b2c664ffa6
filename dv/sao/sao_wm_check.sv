module nv_sao_wm_check (
  input logic               i_clk,
  input logic               i_rst_n,
  input nv_pkg::watermark_t i_wm,
  input logic               i_pic_done_valid
);

  // readers go ahead of a picture in flight by its watermarks, so they never fall while the picture stays
  property p_wm_rises;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_wm.active && $past(i_wm.active) && i_wm.job == $past(i_wm.job) && !$past(i_pic_done_valid))
        |-> (i_wm.sample_rows >= $past(i_wm.sample_rows) && i_wm.mf_rows >= $past(i_wm.mf_rows));
  endproperty
  assert property (p_wm_rises)
  else $error("nv_sao: a watermark of job %0d falls (samples %0d to %0d, motion field %0d to %0d)",
              $sampled(i_wm.job), $past(i_wm.sample_rows), $sampled(i_wm.sample_rows), $past(i_wm.mf_rows),
              $sampled(i_wm.mf_rows));

endmodule

bind nv_sao nv_sao_wm_check u_wm_check (
  .i_clk(i_clk),
  .i_rst_n(i_rst_n),
  .i_wm(o_wm),
  .i_pic_done_valid(o_pic_done_valid)
);
