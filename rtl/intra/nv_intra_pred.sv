module nv_intra_pred
  import nv_pkg::*;
  import nv_intra_pkg::*;
#(
  parameter int unsigned SW = 10
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  // one beat of eight samples (four for a 4x4 block) of row i_row starting at 8 * i_segment
  input  logic                 i_issue,
  input  logic [4:0]           i_row,
  input  logic [1:0]           i_segment,
  // block of the issued beat, and the builder that holds its references
  input  comp_e                i_plane,
  input  logic [2:0]           i_log2,
  input  logic [5:0]           i_mode,
  input  logic [3:0]           i_bit_depth,
  input  logic                 i_ref,
  // references of both builders, read in the second stage
  input  logic [1:0][64:0][SW-1:0] i_top,
  input  logic [1:0][64:0][SW-1:0] i_left,
  input  logic [1:0][31:0][SW-1:0] i_neg,
  input  logic [1:0][SW-1:0]   i_dc,
  output logic                 o_valid,
  output logic [7:0][SW-1:0]   o_pred
);

  typedef logic [SW-1:0] pix_t;

  localparam int unsigned UNIFIED = 97;

  logic        vertical;
  logic signed [6:0] angle;

  assign vertical = i_mode >= 6'd18;
  assign angle    = angle_of(i_mode);

  // stage 1: tap positions
  logic        s1_valid_r;
  logic [7:0][6:0] s1_tap_r;
  logic [7:0][4:0] s1_fact_r;
  logic [7:0][5:0] s1_top_index_r;
  logic [4:0]  s1_row_r;
  logic [4:0]  s1_x0_r;
  comp_e       s1_plane_r;
  logic [2:0]  s1_log2_r;
  logic [5:0]  s1_mode_r;
  logic [3:0]  s1_depth_r;
  logic        s1_ref_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      for (int j = 0; j < 8; j++) begin
        int x;
        int y;
        int position;
        int tap;
        x = 8 * int'(i_segment) + j;
        y = int'(i_row);
        if (vertical) begin
          position = (y + 1) * int'(angle);
          tap      = x + (position >>> 5) + 1;
        end else begin
          position = (x + 1) * int'(angle);
          tap      = y + (position >>> 5) + 1;
        end
        // unified index: 0..31 the projected side, 32..96 the main side from the corner on
        s1_tap_r[j]       <= 7'(tap + 32);
        s1_fact_r[j]      <= 5'(position);
        s1_top_index_r[j] <= 6'(x + 1);
      end
      s1_row_r   <= i_row;
      s1_x0_r    <= {i_segment, 3'b000};
      s1_plane_r <= i_plane;
      s1_log2_r  <= i_log2;
      s1_mode_r  <= i_mode;
      s1_depth_r <= i_bit_depth;
      s1_ref_r   <= i_ref;
    end
  end

  // stage 2: gather from the builder of the beat
  logic        s2_valid_r;
  pix_t [7:0]  s2_tap_a_r;
  pix_t [7:0]  s2_tap_b_r;
  pix_t [7:0]  s2_top_r;
  pix_t        s2_left_r;
  logic [7:0][4:0] s2_fact_r;
  logic [4:0]  s2_row_r;
  logic [4:0]  s2_x0_r;
  comp_e       s2_plane_r;
  logic [2:0]  s2_log2_r;
  logic [5:0]  s2_mode_r;
  logic [3:0]  s2_depth_r;
  pix_t        s2_corner_r;
  pix_t        s2_top_first_r;
  pix_t        s2_left_first_r;
  pix_t        s2_top_far_r;
  pix_t        s2_left_far_r;
  pix_t        s2_dc_r;
  pix_t [64:0] top;
  pix_t [64:0] left;
  pix_t [31:0] neg;
  pix_t [UNIFIED-1:0] unified;
  logic        s1_vertical;

  assign top         = i_top[s1_ref_r];
  assign left        = i_left[s1_ref_r];
  assign neg         = i_neg[s1_ref_r];
  assign s1_vertical = s1_mode_r >= 6'd18;

  always_comb begin
    for (int k = 0; k < UNIFIED; k++) begin
      if (k < 32) begin
        unified[k] = neg[k];
      end else begin
        unified[k] = s1_vertical ? top[k - 32] : left[k - 32];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  // selects written as compares so that no index can leave its array
  function automatic pix_t pick_unified(input pix_t [UNIFIED-1:0] values, input logic [6:0] index);
    pix_t picked;
    picked = values[UNIFIED-1];
    for (int k = 0; k < UNIFIED; k++) begin
      if (int'(index) == k) begin
        picked = values[k];
      end
    end
    return picked;
  endfunction

  function automatic pix_t pick_side(input pix_t [64:0] values, input logic [6:0] index);
    pix_t picked;
    picked = values[64];
    for (int k = 0; k < 65; k++) begin
      if (int'(index) == k) begin
        picked = values[k];
      end
    end
    return picked;
  endfunction

  // the DC value of a 4x4 block is summed here rather than in the builder, to keep it off the chain of
  // dependent 4x4 blocks
  function automatic pix_t small_dc(input pix_t [64:0] top_side, input pix_t [64:0] left_side);
    logic [SW+3:0] sum;
    sum = (SW+4)'(4);
    for (int k = 1; k <= 4; k++) begin
      sum = sum + (SW+4)'(top_side[k]) + (SW+4)'(left_side[k]);
    end
    return pix_t'(sum >> 3);
  endfunction

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      for (int j = 0; j < 8; j++) begin
        s2_tap_a_r[j] <= pick_unified(unified, s1_tap_r[j]);
        s2_tap_b_r[j] <= pick_unified(unified, s1_tap_r[j] + 7'd1);
        s2_top_r[j]   <= pick_side(top, {1'b0, s1_top_index_r[j]});
      end
      s2_left_r       <= pick_side(left, {2'b00, s1_row_r} + 7'd1);
      s2_fact_r       <= s1_fact_r;
      s2_row_r        <= s1_row_r;
      s2_x0_r         <= s1_x0_r;
      s2_plane_r      <= s1_plane_r;
      s2_log2_r       <= s1_log2_r;
      s2_mode_r       <= s1_mode_r;
      s2_depth_r      <= s1_depth_r;
      s2_corner_r     <= top[0];
      s2_top_first_r  <= top[1];
      s2_left_first_r <= left[1];
      s2_top_far_r    <= pick_side(top, 7'((1 << s1_log2_r) + 1));
      s2_left_far_r   <= pick_side(left, 7'((1 << s1_log2_r) + 1));
      s2_dc_r         <= s1_log2_r == 3'd2 ? small_dc(top, left) : i_dc[s1_ref_r];
    end
  end

  // stage 3: interpolation, planar, DC and the edge filters
  logic        s3_valid_r;
  pix_t [7:0]  s3_pred_r;
  pix_t [7:0]  pred_nxt;

  nv_intra_blend #(
    .SW(SW)
  ) u_blend (
    .i_plane(s2_plane_r),
    .i_log2(s2_log2_r),
    .i_mode(s2_mode_r),
    .i_bit_depth(s2_depth_r),
    .i_row(s2_row_r),
    .i_x0(s2_x0_r),
    .i_tap_a(s2_tap_a_r),
    .i_tap_b(s2_tap_b_r),
    .i_fact(s2_fact_r),
    .i_top_sample(s2_top_r),
    .i_left_sample(s2_left_r),
    .i_corner(s2_corner_r),
    .i_top_first(s2_top_first_r),
    .i_left_first(s2_left_first_r),
    .i_top_far(s2_top_far_r),
    .i_left_far(s2_left_far_r),
    .i_dc(s2_dc_r),
    .o_pred(pred_nxt)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_pred_r <= pred_nxt;
    end
  end

  assign o_valid = s3_valid_r;
  assign o_pred  = s3_pred_r;

`ifndef SYNTHESIS
  property p_issue_inside;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_issue |-> i_mode <= 6'd34 && i_log2 >= 3'd2 && i_log2 <= 3'd5 && int'(i_row) < (1 << int'(i_log2))
                  && 8 * int'(i_segment) < (1 << int'(i_log2));
  endproperty
  assert property (p_issue_inside);

  property p_third_stage_inside;
    @(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r |-> s2_mode_r <= 6'd34 && s2_log2_r >= 3'd2 && s2_log2_r <= 3'd5
                     && int'(s2_row_r) < (1 << int'(s2_log2_r)) && int'(s2_x0_r) < (1 << int'(s2_log2_r));
  endproperty
  assert property (p_third_stage_inside);

  // the first tap of every sample of a 4x4 block lies within its 2N + 1 main references or the projected ones
  property p_taps_inside;
    @(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_log2_r == 3'd2 && s1_mode_r >= 6'd2
        |-> s1_tap_r[0] >= 7'd28 && s1_tap_r[3] <= 7'd40;
  endproperty
  assert property (p_taps_inside);
`endif

endmodule
