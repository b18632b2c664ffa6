module nv_resid_last
  import nv_pkg::*;
  import nv_resid_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic                 i_used,
  input  logic [2:0]           i_log2_size,
  input  logic                 i_chroma,
  input  scan_e                i_scan,
  input  logic [3:0]           i_prefix_x,
  input  logic [3:0]           i_prefix_y,
  input  logic [2:0]           i_suffix_x,
  input  logic [2:0]           i_suffix_y,
  output logic                 o_outside,
  output logic [5:0]           o_sb,
  output logic [3:0]           o_pos,
  output logic [5:0]           o_yx,
  output logic [CTX_IDX_W-1:0] o_sig_ctx
);

  logic [1:0] grid_log2;
  logic [4:0] last_x_raw;
  logic [4:0] last_y_raw;
  logic [4:0] last_x;
  logic [4:0] last_y;

  assign grid_log2 = 2'(i_log2_size - 3'd2);

  // last position (7.4.9.11), with the vertical scan swapping the axes
  function automatic logic [4:0] last_value(input logic [3:0] prefix, input logic [2:0] suffix);
    logic [4:0] v;
    if (prefix > 4'd3) begin
      v = 5'((5'd1 << ((prefix >> 1) - 4'd1)) * (5'd2 + 5'(prefix[0])) + 5'(suffix));
    end else begin
      v = 5'(prefix);
    end
    return v;
  endfunction

  always_comb begin
    last_x_raw = last_value(i_prefix_x, i_suffix_x);
    last_y_raw = last_value(i_prefix_y, i_suffix_y);
    last_x     = i_scan == SCAN_VERT ? last_y_raw : last_x_raw;
    last_y     = i_scan == SCAN_VERT ? last_x_raw : last_y_raw;
    o_outside  = (6'(last_x) >> i_log2_size) != '0 || (6'(last_y) >> i_log2_size) != '0;
  end

  // last group and position in it; only a corrupt prefix and suffix land outside, and the scan then starts at
  // the last group
  assign o_sb  = o_outside ? 6'((1 << (2 * grid_log2)) - 1)
                           : GRID_INDEX[grid_log2][i_scan][{last_y[4:2], last_x[4:2]} & 6'(((1 << grid_log2) - 1) * 9)];
  assign o_pos = o_outside ? 4'd15 : POS4_INDEX[i_scan][{last_y[1:0], last_x[1:0]}];
  assign o_yx  = GRID[grid_log2][i_scan][o_sb];

  // the flag below the last position; no group to the right or below is coded yet
  assign o_sig_ctx = CTX_IDX_W'(CTX_SIG_COEFF) +
                     CTX_IDX_W'(sig_ctx_inc(i_log2_size, i_chroma, i_scan, o_yx[2:0], o_yx[5:3],
                                            POS4[i_scan][o_pos - 4'd1], 2'b00));

`ifndef SYNTHESIS
  property p_group_in_grid;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_used |-> (int'(o_sb) < (1 << (2 * int'(grid_log2))) && int'(o_yx[2:0]) < (1 << int'(grid_log2)) &&
                  int'(o_yx[5:3]) < (1 << int'(grid_log2)));
  endproperty
  assert property (p_group_in_grid);

  property p_inside_matches;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_used && !o_outside) |-> (o_yx == {last_y[4:2], last_x[4:2]} && POS4[i_scan][o_pos] == {last_y[1:0], last_x[1:0]});
  endproperty
  assert property (p_inside_matches);
`endif

endmodule
