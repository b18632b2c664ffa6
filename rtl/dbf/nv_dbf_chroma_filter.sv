module nv_dbf_chroma_filter
  import nv_pkg::*;
  import nv_dbf_pkg::*;
#(
  parameter int unsigned INFO_W = 8
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_valid,
  // per line: Cb p1 p0 q0 q1, then Cr p1 p0 q0 q1
  input  sample_t [3:0][7:0]    i_line,
  input  logic [3:0]            i_line_enable,
  input  logic [1:0]            i_bs,
  input  logic signed [6:0]     i_qp_avg,
  input  logic signed [3:0]     i_tc_offset_div2,
  input  logic                  i_keep_p,
  input  logic                  i_keep_q,
  input  logic signed [4:0]     i_cb_qp_offset,
  input  logic signed [4:0]     i_cr_qp_offset,
  input  logic [3:0]            i_bit_depth,
  input  logic [INFO_W-1:0]     i_tag,
  output logic                  o_valid,
  output sample_t [3:0][7:0]    o_line,
  output logic [INFO_W-1:0]     o_tag
);

  // 4 x (q0 - p0) + p1 - q1 needs 14 bits at 10 bits per sample
  localparam int unsigned D_W = 14;

  typedef logic signed [D_W-1:0] diff_t;

  // stage 1: tC of each component from its chroma QP
  logic                 s1_valid_r;
  sample_t [3:0][7:0]   s1_line_r;
  logic [3:0]           s1_enable_r;
  logic [6:0]           s1_tc_cb_r;
  logic [6:0]           s1_tc_cr_r;
  logic                 s1_keep_p_r;
  logic                 s1_keep_q_r;
  logic [INFO_W-1:0]    s1_tag_r;

  function automatic logic [6:0] chroma_tc(input logic signed [6:0] qp_avg, input logic signed [4:0] offset,
                                           input logic signed [3:0] tc_offset_div2, input logic [3:0] depth_shift);
    logic signed [7:0] qpc;
    logic [5:0]        q;
    qpc = chroma_qp(8'(qp_avg) + 8'(offset));
    q   = clip_index(9'(qpc) + 9'sd2 + 9'(signed'({tc_offset_div2, 1'b0})), 6'd53);
    return 7'(tc_table(q)) << depth_shift;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  // chroma edges are filtered only where the luma boundary strength is 2
  always_ff @(posedge i_clk) begin
    s1_line_r   <= i_line;
    s1_enable_r <= i_bs == 2'd2 ? i_line_enable : 4'b0000;
    s1_tc_cb_r  <= chroma_tc(i_qp_avg, i_cb_qp_offset, i_tc_offset_div2, i_bit_depth - 4'd8);
    s1_tc_cr_r  <= chroma_tc(i_qp_avg, i_cr_qp_offset, i_tc_offset_div2, i_bit_depth - 4'd8);
    s1_keep_p_r <= i_keep_p;
    s1_keep_q_r <= i_keep_q;
    s1_tag_r    <= i_tag;
  end

  // stage 2: the chroma filter of 8.7.2.5.5
  sample_t [3:0][7:0] filtered;
  sample_t            max_sample;

  /* verilator lint_off UNUSEDSIGNAL */
  // the result is clipped to the sample range, so its upper bits are unused
  function automatic sample_t clip_sample(input diff_t value, input sample_t top);
    logic [D_W-1:0] limited;
    limited = value < 0 ? '0 : (value > diff_t'(top) ? D_W'(top) : value);
    return limited[SAMPLE_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign max_sample = sample_t'((11'd1 << i_bit_depth) - 11'd1);

  always_comb begin
    filtered = s1_line_r;
    for (int line = 0; line < 4; line++) begin
      for (int comp = 0; comp < 2; comp++) begin
        diff_t p1;
        diff_t p0;
        diff_t q0;
        diff_t q1;
        diff_t tc;
        diff_t delta;
        p1 = diff_t'(s1_line_r[line][4 * comp + 0]);
        p0 = diff_t'(s1_line_r[line][4 * comp + 1]);
        q0 = diff_t'(s1_line_r[line][4 * comp + 2]);
        q1 = diff_t'(s1_line_r[line][4 * comp + 3]);
        tc = comp == 0 ? diff_t'(s1_tc_cb_r) : diff_t'(s1_tc_cr_r);
        delta = ((((q0 - p0) <<< 2) + p1 - q1 + 4) >>> 3);
        delta = delta < -tc ? -tc : (delta > tc ? tc : delta);
        if (s1_enable_r[line] && !s1_keep_p_r) begin
          filtered[line][4 * comp + 1] = clip_sample(p0 + delta, max_sample);
        end
        if (s1_enable_r[line] && !s1_keep_q_r) begin
          filtered[line][4 * comp + 2] = clip_sample(q0 - delta, max_sample);
        end
      end
    end
  end

  logic                 s2_valid_r;
  sample_t [3:0][7:0]   s2_line_r;
  logic [INFO_W-1:0]    s2_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_line_r <= filtered;
    s2_tag_r  <= s1_tag_r;
  end

  assign o_valid = s2_valid_r;
  assign o_line  = s2_line_r;
  assign o_tag   = s2_tag_r;

`ifndef SYNTHESIS
  property p_bit_depth;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_bit_depth >= 4'd8 && i_bit_depth <= 4'd10);
  endproperty
  assert property (p_bit_depth);
`endif

endmodule
