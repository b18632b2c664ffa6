module nv_resid_group
  import nv_pkg::*;
  import nv_resid_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic                 i_used,
  input  logic [2:0]           i_log2_size,
  input  logic                 i_chroma,
  input  scan_e                i_scan,
  input  logic [5:0]           i_sb,
  input  logic [63:0]          i_csbf,
  input  logic [15:0]          i_sig,
  input  logic [3:0]           i_n,
  input  logic                 i_infer_dc,
  input  logic [3:0]           i_pos,
  // position and contexts of the sub-block
  output logic [5:0]           o_yx,
  output logic [CTX_IDX_W-1:0] o_csbf_ctx,
  output logic [CTX_IDX_W-1:0] o_sig_ctx_first,
  output logic [CTX_IDX_W-1:0] o_sig_ctx_next,
  // significance so far
  output logic [3:0]           o_sig_high,
  output logic [3:0]           o_sig_low,
  output logic [4:0]           o_sig_count,
  output logic [3:0]           o_sig_next,
  // significance after flag n, for either value of it
  output logic [15:0]          o_end_zero,
  output logic [15:0]          o_end_one,
  output logic [3:0]           o_end_high_zero,
  output logic [3:0]           o_end_high_one,
  output logic [4:0]           o_end_count_zero,
  output logic [4:0]           o_end_count_one
);

  logic [1:0] grid_log2;
  logic [2:0] grid_last;
  logic [2:0] group_x;
  logic [2:0] group_y;
  logic [1:0] prev_csbf;

  assign grid_log2 = 2'(i_log2_size - 3'd2);
  assign grid_last = 3'((1 << grid_log2) - 1);
  assign o_yx      = GRID[grid_log2][i_scan][i_sb];
  assign group_x   = o_yx[2:0];
  assign group_y   = o_yx[5:3];

  // coded_sub_block_flag of the groups to the right and below
  always_comb begin
    prev_csbf = '0;
    if (group_x < grid_last) begin
      prev_csbf[0] = i_csbf[{group_y, group_x + 3'd1}];
    end
    if (group_y < grid_last) begin
      prev_csbf[1] = i_csbf[{group_y + 3'd1, group_x}];
    end
  end

  // contexts
  assign o_csbf_ctx      = CTX_IDX_W'(CTX_CODED_SUB_BLOCK) + CTX_IDX_W'({i_chroma, prev_csbf != '0});
  assign o_sig_ctx_first = CTX_IDX_W'(CTX_SIG_COEFF) +
                           CTX_IDX_W'(sig_ctx_inc(i_log2_size, i_chroma, i_scan, group_x, group_y, POS4[i_scan][15],
                                                  prev_csbf));
  assign o_sig_ctx_next  = CTX_IDX_W'(CTX_SIG_COEFF) +
                           CTX_IDX_W'(sig_ctx_inc(i_log2_size, i_chroma, i_scan, group_x, group_y,
                                                  POS4[i_scan][i_n - 4'd1], prev_csbf));

  // significance bookkeeping
  assign o_sig_high  = highest_index(i_sig, 5'd16);
  assign o_sig_low   = lowest_index(i_sig);
  assign o_sig_count = count_ones(i_sig);
  assign o_sig_next  = highest_index(i_sig, {1'b0, i_pos});

  // the inferred DC flag counts when flag 1 is 0 in a group whose flag was coded
  always_comb begin
    o_end_zero = i_sig & ~(16'(1) << i_n);
    if (i_n == 4'd1 && i_infer_dc) begin
      o_end_zero[0] = 1'b1;
    end
    o_end_one = i_sig | (16'(1) << i_n);
  end

  assign o_end_high_zero  = highest_index(o_end_zero, 5'd16);
  assign o_end_high_one   = highest_index(o_end_one, 5'd16);
  assign o_end_count_zero = count_ones(o_end_zero);
  assign o_end_count_one  = count_ones(o_end_one);

`ifndef SYNTHESIS
  property p_group_in_grid;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_used |-> (int'(group_x) < (1 << int'(grid_log2)) && int'(group_y) < (1 << int'(grid_log2)));
  endproperty
  assert property (p_group_in_grid);

  property p_sig_bounds;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_used && i_sig != '0) |-> (i_sig[o_sig_high] && i_sig[o_sig_low] && (i_sig >> o_sig_high) == 16'd1 &&
                                   o_sig_count != '0);
  endproperty
  assert property (p_sig_bounds);
`endif

endmodule
