// nv_sao raises no error event
always @(posedge clk) begin
  if (rst_n && sao_err_valid !== 1'b0) begin
    $error("nv_sao error event: valid %b class %0d detail %0d ctb %0d", sao_err_valid,
           sao_err.err_class, sao_err.detail, sao_err.ctb_addr);
    errors++;
  end
end
