module nv_dbf_luma_filter
  import nv_pkg::*;
  import nv_dbf_pkg::*;
#(
  parameter int unsigned INFO_W = 8
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_valid,
  input  sample_t [3:0][7:0]    i_line,
  input  seg_param_t            i_param,
  input  logic [3:0]            i_bit_depth,
  input  logic [INFO_W-1:0]      i_tag,
  output logic                  o_valid,
  output sample_t [3:0][7:0]    o_line,
  output logic [INFO_W-1:0]      o_tag
);

  // 9 x (q0 - p0) and the 8-sample sums of the strong filter need 15 bits at 10 bits per sample
  localparam int unsigned D_W = 15;

  typedef logic signed [D_W-1:0] diff_t;

  // stage 1: thresholds and second differences
  logic                 s1_valid_r;
  sample_t [3:0][7:0]   s1_line_r;
  logic [1:0]           s1_bs_r;
  logic                 s1_keep_p_r;
  logic                 s1_keep_q_r;
  logic [8:0]           s1_beta_r;
  logic [6:0]           s1_tc_r;
  logic [11:0]          s1_dp0_r;
  logic [11:0]          s1_dp3_r;
  logic [11:0]          s1_dq0_r;
  logic [11:0]          s1_dq3_r;
  logic [INFO_W-1:0]     s1_tag_r;

  logic [5:0]  beta_q;
  logic [5:0]  tc_q;
  logic [8:0]  beta_nxt;
  logic [6:0]  tc_nxt;
  logic [3:0]  depth_shift;

  function automatic logic [11:0] second_diff(input sample_t a, input sample_t b, input sample_t c);
    diff_t value;
    value = diff_t'(a) - (diff_t'(b) <<< 1) + diff_t'(c);
    return value < 0 ? 12'(-value) : 12'(value);
  endfunction

  function automatic logic [10:0] abs_diff(input sample_t a, input sample_t b);
    return a > b ? 11'(a - b) : 11'(b - a);
  endfunction

  assign depth_shift = i_bit_depth - 4'd8;
  assign beta_q      = clip_index(9'(i_param.qp_avg) + 9'(signed'({i_param.beta_offset_div2, 1'b0})), 6'd51);
  assign tc_q        = clip_index(9'(i_param.qp_avg) + 9'(signed'({i_param.tc_offset_div2, 1'b0}))
                                  + (i_param.bs == 2'd2 ? 9'sd2 : 9'sd0), 6'd53);
  assign beta_nxt    = 9'(beta_table(beta_q)) << depth_shift;
  assign tc_nxt      = 7'(tc_table(tc_q)) << depth_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_line_r  <= i_line;
    s1_bs_r     <= i_param.bs;
    s1_keep_p_r <= i_param.keep_p;
    s1_keep_q_r <= i_param.keep_q;
    s1_beta_r  <= beta_nxt;
    s1_tc_r    <= tc_nxt;
    s1_dp0_r   <= second_diff(i_line[0][1], i_line[0][2], i_line[0][3]);
    s1_dp3_r   <= second_diff(i_line[3][1], i_line[3][2], i_line[3][3]);
    s1_dq0_r   <= second_diff(i_line[0][6], i_line[0][5], i_line[0][4]);
    s1_dq3_r   <= second_diff(i_line[3][6], i_line[3][5], i_line[3][4]);
    s1_tag_r   <= i_tag;
  end

  // stage 2: decisions of 8.7.2.5.3 and the normal filter's delta
  logic                 s2_valid_r;
  sample_t [3:0][7:0]   s2_line_r;
  logic                 s2_keep_p_r;
  logic                 s2_keep_q_r;
  logic [6:0]           s2_tc_r;
  logic                 s2_filter_r;
  logic                 s2_strong_r;
  logic                 s2_side_p_r;
  logic                 s2_side_q_r;
  diff_t [3:0]          s2_delta_r;
  logic [INFO_W-1:0]     s2_tag_r;

  logic [13:0] d_sum;
  logic        strong_0;
  logic        strong_3;
  logic [9:0]  side_threshold;
  diff_t [3:0] delta_nxt;

  function automatic logic strong_line(input sample_t p3, input sample_t p0, input sample_t q0,
                                       input sample_t q3, input logic [11:0] dpq,
                                       input logic [8:0] beta, input logic [6:0] tc);
    logic [11:0] edge_sum;
    logic [9:0]  tc_limit;
    edge_sum = 12'(abs_diff(p3, p0)) + 12'(abs_diff(q0, q3));
    tc_limit = (10'(tc) * 10'd5 + 10'd1) >> 1;
    return (13'(dpq) << 1) < 13'(beta >> 2) && edge_sum < 12'(beta >> 3)
           && abs_diff(p0, q0) < 11'(tc_limit);
  endfunction

  assign d_sum          = 14'(s1_dp0_r) + 14'(s1_dq0_r) + 14'(s1_dp3_r) + 14'(s1_dq3_r);
  assign strong_0       = strong_line(s1_line_r[0][0], s1_line_r[0][3], s1_line_r[0][4], s1_line_r[0][7],
                                      s1_dp0_r + s1_dq0_r, s1_beta_r, s1_tc_r);
  assign strong_3       = strong_line(s1_line_r[3][0], s1_line_r[3][3], s1_line_r[3][4], s1_line_r[3][7],
                                      s1_dp3_r + s1_dq3_r, s1_beta_r, s1_tc_r);
  assign side_threshold = 10'((11'(s1_beta_r) + 11'(s1_beta_r >> 1)) >> 3);

  always_comb begin
    for (int line = 0; line < 4; line++) begin
      delta_nxt[line] = (diff_t'(9) * (diff_t'(s1_line_r[line][4]) - diff_t'(s1_line_r[line][3]))
                         - diff_t'(3) * (diff_t'(s1_line_r[line][5]) - diff_t'(s1_line_r[line][2]))
                         + diff_t'(8)) >>> 4;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_line_r   <= s1_line_r;
    s2_keep_p_r <= s1_keep_p_r;
    s2_keep_q_r <= s1_keep_q_r;
    s2_tc_r     <= s1_tc_r;
    s2_filter_r <= s1_bs_r != 2'd0 && d_sum < 14'(s1_beta_r);
    s2_strong_r <= strong_0 && strong_3;
    s2_side_p_r <= 13'(s1_dp0_r) + 13'(s1_dp3_r) < 13'(side_threshold);
    s2_side_q_r <= 13'(s1_dq0_r) + 13'(s1_dq3_r) < 13'(side_threshold);
    s2_delta_r  <= delta_nxt;
    s2_tag_r    <= s1_tag_r;
  end

  // stage 3: strong or normal filtering of each line
  sample_t [3:0][7:0] filtered;
  sample_t            max_sample;

  // the bounds lie within the sample range, so the result fits a sample and its upper bits are unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sample_t clip_to(input diff_t value, input diff_t low, input diff_t high);
    logic [D_W-1:0] limited;
    limited = value < low ? low : (value > high ? high : value);
    return limited[SAMPLE_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign max_sample = sample_t'((11'd1 << i_bit_depth) - 11'd1);

  always_comb begin
    filtered = s2_line_r;
    for (int line = 0; line < 4; line++) begin
      diff_t p3;
      diff_t p2;
      diff_t p1;
      diff_t p0;
      diff_t q0;
      diff_t q1;
      diff_t q2;
      diff_t q3;
      diff_t tc2;
      diff_t tc;
      diff_t half_tc;
      diff_t delta;
      diff_t delta_side;
      diff_t top;
      p3 = diff_t'(s2_line_r[line][0]);
      p2 = diff_t'(s2_line_r[line][1]);
      p1 = diff_t'(s2_line_r[line][2]);
      p0 = diff_t'(s2_line_r[line][3]);
      q0 = diff_t'(s2_line_r[line][4]);
      q1 = diff_t'(s2_line_r[line][5]);
      q2 = diff_t'(s2_line_r[line][6]);
      q3 = diff_t'(s2_line_r[line][7]);
      tc = diff_t'(s2_tc_r);
      tc2 = tc <<< 1;
      half_tc = tc >>> 1;
      top = diff_t'(max_sample);
      delta = s2_delta_r[line];
      delta_side = '0;
      if (s2_filter_r && s2_strong_r) begin
        if (!s2_keep_p_r) begin
          filtered[line][3] = clip_to((p2 + (p1 <<< 1) + (p0 <<< 1) + (q0 <<< 1) + q1 + 4) >>> 3, p0 - tc2, p0 + tc2);
          filtered[line][2] = clip_to((p2 + p1 + p0 + q0 + 2) >>> 2, p1 - tc2, p1 + tc2);
          filtered[line][1] = clip_to(((p3 <<< 1) + diff_t'(3) * p2 + p1 + p0 + q0 + 4) >>> 3, p2 - tc2, p2 + tc2);
        end
        if (!s2_keep_q_r) begin
          filtered[line][4] = clip_to((p1 + (p0 <<< 1) + (q0 <<< 1) + (q1 <<< 1) + q2 + 4) >>> 3, q0 - tc2, q0 + tc2);
          filtered[line][5] = clip_to((p0 + q0 + q1 + q2 + 2) >>> 2, q1 - tc2, q1 + tc2);
          filtered[line][6] = clip_to((p0 + q0 + q1 + diff_t'(3) * q2 + (q3 <<< 1) + 4) >>> 3, q2 - tc2, q2 + tc2);
        end
      end else if (s2_filter_r) begin
        if ((delta < 0 ? -delta : delta) < diff_t'(10) * tc) begin
          delta = delta < -tc ? -tc : (delta > tc ? tc : delta);
          if (!s2_keep_p_r) begin
            filtered[line][3] = clip_to(p0 + delta, 0, top);
            if (s2_side_p_r) begin
              delta_side = ((((p2 + p0 + 1) >>> 1) - p1 + delta) >>> 1);
              delta_side = delta_side < -half_tc ? -half_tc : (delta_side > half_tc ? half_tc : delta_side);
              filtered[line][2] = clip_to(p1 + delta_side, 0, top);
            end
          end
          if (!s2_keep_q_r) begin
            filtered[line][4] = clip_to(q0 - delta, 0, top);
            if (s2_side_q_r) begin
              delta_side = ((((q2 + q0 + 1) >>> 1) - q1 - delta) >>> 1);
              delta_side = delta_side < -half_tc ? -half_tc : (delta_side > half_tc ? half_tc : delta_side);
              filtered[line][5] = clip_to(q1 + delta_side, 0, top);
            end
          end
        end
      end
    end
  end

  logic                 s3_valid_r;
  sample_t [3:0][7:0]   s3_line_r;
  logic [INFO_W-1:0]     s3_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_line_r <= filtered;
    s3_tag_r  <= s2_tag_r;
  end

  assign o_valid = s3_valid_r;
  assign o_line  = s3_line_r;
  assign o_tag   = s3_tag_r;

`ifndef SYNTHESIS
  property p_bit_depth;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_bit_depth >= 4'd8 && i_bit_depth <= 4'd10);
  endproperty
  assert property (p_bit_depth);
`endif

endmodule
