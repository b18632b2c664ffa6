module nv_mvd_refs
  import nv_pkg::*;
  import nv_mvd_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_pic_beat,
  input  logic                          i_slice_beat,
  input  param_beat_t                   i_beat,
  input  logic                          i_setup,
  output logic                          o_setup_last,
  output pic_param_t                    o_pic,
  output slice_param_t                  o_slice,
  output ref_info_t [1:0][MAX_REFS-1:0] o_refs,
  output logic                          o_no_backward
);

  // the whole parameter records are kept; this unit reads some of their fields
  /* verilator lint_off UNUSEDSIGNAL */
  ref_pic_t setup_pic;
  /* verilator lint_on UNUSEDSIGNAL */

  nv_param_shadow #(
    .RECORD_W($bits(pic_param_t))
  ) u_pic (
    .i_clk(i_clk),
    .i_wr(i_pic_beat),
    .i_index(i_beat.index),
    .i_word(i_beat.word),
    .o_record(o_pic)
  );

  nv_param_shadow #(
    .RECORD_W($bits(slice_param_t))
  ) u_slice (
    .i_clk(i_clk),
    .i_wr(i_slice_beat),
    .i_index(i_beat.index),
    .i_word(i_beat.word),
    .o_record(o_slice)
  );

  // per reference index: picture, long-term state and clipped POC distance
  ref_info_t [1:0][MAX_REFS-1:0] refs_r;
  logic                          no_backward_r;
  logic [4:0]                    setup_r;
  ref_entry_t                    setup_entry;
  logic signed [POC_W-1:0]       setup_diff;
  logic [4:0]                    setup_count;

  assign setup_entry = setup_r[4] ? o_slice.list1[setup_r[3:0]] : o_slice.list0[setup_r[3:0]];
  assign setup_pic   = o_pic.refs[setup_entry.slot];
  assign setup_diff  = $signed(o_pic.poc) - $signed(setup_pic.poc);
  assign setup_count = setup_r[4] ? o_slice.num_ref_idx_l1 : o_slice.num_ref_idx_l0;

  assign o_setup_last  = setup_r == 5'd31;
  assign o_refs        = refs_r;
  assign o_no_backward = no_backward_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r <= '0;
    end else if (i_setup) begin
      setup_r <= setup_r + 1'b1;
    end else begin
      setup_r <= '0;
    end
  end

  // the slice's reference table, one entry a cycle
  always_ff @(posedge i_clk) begin
    if (i_setup) begin
      refs_r[setup_r[4]][setup_r[3:0]].pic       <= setup_entry;
      refs_r[setup_r[4]][setup_r[3:0]].long_term <= setup_pic.long_term;
      refs_r[setup_r[4]][setup_r[3:0]].poc_diff  <= setup_diff > 32'sd127 ? 8'sd127
                                                  : setup_diff < -32'sd128 ? -8'sd128 : 8'(setup_diff);
      if (setup_r == '0) begin
        no_backward_r <= 1'b1;
      end
      if (5'(setup_r[3:0]) < setup_count && setup_diff < 0 && (setup_r[4] == 1'b0 || o_slice.slice_type == SLICE_B)) begin
        no_backward_r <= 1'b0;
      end
    end
  end

  logic unused_bits;
  assign unused_bits = ^{i_beat.aux};

`ifndef SYNTHESIS
  // parameters change only between slices, never while the table is built
  property p_setup_quiet;
    @(posedge i_clk) disable iff (!i_rst_n) i_setup |-> !(i_pic_beat || i_slice_beat);
  endproperty
  assert property (p_setup_quiet);
`endif

endmodule
