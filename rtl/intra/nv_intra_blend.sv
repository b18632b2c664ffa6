module nv_intra_blend
  import nv_pkg::*;
  import nv_intra_pkg::*;
#(
  parameter int unsigned SW = 10
) (
  input  comp_e                i_plane,
  input  logic [2:0]           i_log2,
  input  logic [5:0]           i_mode,
  input  logic [3:0]           i_bit_depth,
  input  logic [4:0]           i_row,
  input  logic [4:0]           i_x0,
  // gathered taps and references of one beat
  input  logic [7:0][SW-1:0]   i_tap_a,
  input  logic [7:0][SW-1:0]   i_tap_b,
  input  logic [7:0][4:0]      i_fact,
  input  logic [7:0][SW-1:0]   i_top_sample,
  input  logic [SW-1:0]        i_left_sample,
  input  logic [SW-1:0]        i_corner,
  input  logic [SW-1:0]        i_top_first,
  input  logic [SW-1:0]        i_left_first,
  input  logic [SW-1:0]        i_top_far,
  input  logic [SW-1:0]        i_left_far,
  input  logic [SW-1:0]        i_dc,
  output logic [7:0][SW-1:0]   o_pred
);

  typedef logic [SW-1:0] pix_t;

  logic        edge_filters;

  assign edge_filters = i_plane == COMP_Y && i_log2 != 3'd5;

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
      x     = int'(i_x0) + j;
      y     = int'(i_row);
      value = 0;
      if (i_mode == 6'd0) begin
        value = ((size - 1 - x) * int'(i_left_sample) + (x + 1) * int'(i_top_far)
               + (size - 1 - y) * int'(i_top_sample[j]) + (y + 1) * int'(i_left_far) + size) >> (int'(i_log2) + 1);
      end else if (i_mode == 6'd1) begin
        value = dc;
        if (edge_filters) begin
          if (x == 0 && y == 0) begin
            value = (int'(i_left_first) + 2 * dc + int'(i_top_first) + 2) >> 2;
          end else if (y == 0) begin
            value = (int'(i_top_sample[j]) + 3 * dc + 2) >> 2;
          end else if (x == 0) begin
            value = (int'(i_left_sample) + 3 * dc + 2) >> 2;
          end
        end
      end else begin
        value = ((32 - int'(i_fact[j])) * int'(i_tap_a[j]) + int'(i_fact[j]) * int'(i_tap_b[j]) + 16) >> 5;
        if (edge_filters && i_mode == 6'd26 && x == 0) begin
          value = int'(clip_pixel(int'(i_top_first) + ((int'(i_left_sample) - int'(i_corner)) >>> 1), i_bit_depth));
        end
        if (edge_filters && i_mode == 6'd10 && y == 0) begin
          value = int'(clip_pixel(int'(i_left_first) + ((int'(i_top_sample[j]) - int'(i_corner)) >>> 1), i_bit_depth));
        end
      end
      o_pred[j] = (i_log2 == 3'd2 && j >= 4) ? '0 : clip_pixel(value, i_bit_depth);
    end
  end

`ifndef SYNTHESIS
  // a 4x4 block fills the low four samples of a beat, and the rest stay zero
  always_comb begin
    assert final (i_log2 != 3'd2 || o_pred[7:4] == '0) else $error("blend: 4x4 beat with upper samples set");
  end
`endif

endmodule
