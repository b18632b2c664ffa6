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
  // block, stable while its beats are in flight
  input  comp_e                i_plane,
  input  logic [2:0]           i_log2,
  input  logic [5:0]           i_mode,
  input  logic [3:0]           i_bit_depth,
  input  logic [64:0][SW-1:0]  i_top,
  input  logic [64:0][SW-1:0]  i_left,
  input  logic [31:0][SW-1:0]  i_neg,
  input  logic [SW-1:0]        i_dc,
  // a beat in the first stage still reads the block's parameters in the next cycle
  output logic                 o_busy,
  output logic                 o_valid,
  output logic [7:0][SW-1:0]   o_pred
);

  typedef logic [SW-1:0] pix_t;

  localparam int unsigned UNIFIED = 97;

  logic        vertical;
  logic signed [6:0] angle;
  logic        edge_filters;

  assign vertical     = i_mode >= 6'd18;
  assign angle        = angle_of(i_mode);
  assign edge_filters = i_plane == COMP_Y && i_log2 != 3'd5;

  // stage 1: tap positions
  logic        s1_valid_r;
  logic [7:0][6:0] s1_tap_r;
  logic [7:0][4:0] s1_fact_r;
  logic [7:0][5:0] s1_top_index_r;
  logic [4:0]  s1_row_r;
  logic [4:0]  s1_x0_r;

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
      s1_row_r <= i_row;
      s1_x0_r  <= {i_segment, 3'b000};
    end
  end

  // stage 2: gather
  logic        s2_valid_r;
  pix_t [7:0]  s2_tap_a_r;
  pix_t [7:0]  s2_tap_b_r;
  pix_t [7:0]  s2_top_r;
  pix_t        s2_left_r;
  logic [7:0][4:0] s2_fact_r;
  logic [4:0]  s2_row_r;
  logic [4:0]  s2_x0_r;
  pix_t [UNIFIED-1:0] unified;

  always_comb begin
    for (int k = 0; k < UNIFIED; k++) begin
      if (k < 32) begin
        unified[k] = i_neg[k];
      end else begin
        unified[k] = vertical ? i_top[k - 32] : i_left[k - 32];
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

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      for (int j = 0; j < 8; j++) begin
        s2_tap_a_r[j] <= pick_unified(unified, s1_tap_r[j]);
        s2_tap_b_r[j] <= pick_unified(unified, s1_tap_r[j] + 7'd1);
        s2_top_r[j]   <= pick_side(i_top, {1'b0, s1_top_index_r[j]});
      end
      s2_left_r <= pick_side(i_left, {2'b00, s1_row_r} + 7'd1);
      s2_fact_r <= s1_fact_r;
      s2_row_r  <= s1_row_r;
      s2_x0_r   <= s1_x0_r;
    end
  end

  // stage 3: interpolation, planar, DC and the edge filters
  logic        s3_valid_r;
  pix_t [7:0]  s3_pred_r;
  pix_t [7:0]  pred_nxt;

  function automatic pix_t clip_pixel(input int value, input logic [3:0] depth);
    int max_value;
    max_value = (1 << int'(depth)) - 1;
    if (value < 0) begin
      return '0;
    end
    if (value > max_value) begin
      return pix_t'(max_value);
    end
    return pix_t'(value);
  endfunction

  always_comb begin
    int size;
    int x;
    int y;
    int value;
    int dc;
    size = 1 << int'(i_log2);
    dc   = int'(i_dc);
    for (int j = 0; j < 8; j++) begin
      x     = int'(s2_x0_r) + j;
      y     = int'(s2_row_r);
      value = 0;
      if (i_mode == 6'd0) begin
        value = ((size - 1 - x) * int'(s2_left_r) + (x + 1) * int'(pick_side(i_top, 7'(size + 1)))
               + (size - 1 - y) * int'(s2_top_r[j]) + (y + 1) * int'(pick_side(i_left, 7'(size + 1))) + size) >> (int'(i_log2) + 1);
      end else if (i_mode == 6'd1) begin
        value = dc;
        if (edge_filters) begin
          if (x == 0 && y == 0) begin
            value = (int'(i_left[1]) + 2 * dc + int'(i_top[1]) + 2) >> 2;
          end else if (y == 0) begin
            value = (int'(s2_top_r[j]) + 3 * dc + 2) >> 2;
          end else if (x == 0) begin
            value = (int'(s2_left_r) + 3 * dc + 2) >> 2;
          end
        end
      end else begin
        value = ((32 - int'(s2_fact_r[j])) * int'(s2_tap_a_r[j]) + int'(s2_fact_r[j]) * int'(s2_tap_b_r[j]) + 16) >> 5;
        if (edge_filters && i_mode == 6'd26 && x == 0) begin
          value = int'(clip_pixel(int'(i_top[1]) + ((int'(s2_left_r) - int'(i_top[0])) >>> 1), i_bit_depth));
        end
        if (edge_filters && i_mode == 6'd10 && y == 0) begin
          value = int'(clip_pixel(int'(i_left[1]) + ((int'(s2_top_r[j]) - int'(i_left[0])) >>> 1), i_bit_depth));
        end
      end
      pred_nxt[j] = (i_log2 == 3'd2 && j >= 4) ? '0 : clip_pixel(value, i_bit_depth);
    end
  end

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

  assign o_busy  = s1_valid_r;
  assign o_valid = s3_valid_r;
  assign o_pred  = s3_pred_r;

endmodule
