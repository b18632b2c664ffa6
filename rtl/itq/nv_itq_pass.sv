module nv_itq_pass
  import nv_itq_pkg::*;
#(
  parameter int unsigned TAG_W = 8
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic               i_valid,
  input  val16_t [7:0]       i_x,
  input  logic [4:0]         i_k0,
  input  logic               i_first,
  input  logic               i_last,
  input  logic [2:0]         i_log2,
  input  xform_e             i_mode,
  input  logic [3:0]         i_shift,
  input  logic [TAG_W-1:0]   i_tag,
  output logic               o_valid,
  output val16_t [7:0]       o_y,
  output logic [1:0]         o_beat,
  output logic               o_last,
  output logic [TAG_W-1:0]   o_tag
);

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0]  acc_t;

  function automatic logic [31:0][15:0][COEF_W-1:0] dct_table();
    logic [31:0][15:0][COEF_W-1:0] table_out;
    for (int k = 0; k < 32; k++) begin
      for (int n = 0; n < 16; n++) begin
        table_out[k][n] = COEF_W'(dct32(k, n));
      end
    end
    return table_out;
  endfunction

  function automatic logic [3:0][3:0][COEF_W-1:0] dst_table();
    logic [3:0][3:0][COEF_W-1:0] table_out;
    for (int k = 0; k < 4; k++) begin
      for (int n = 0; n < 4; n++) begin
        table_out[k][n] = COEF_W'(dst4(k, n));
      end
    end
    return table_out;
  endfunction

  localparam logic [31:0][15:0][COEF_W-1:0] DCT_TABLE = dct_table();
  localparam logic [3:0][3:0][COEF_W-1:0]   DST_TABLE = dst_table();

  // input register
  logic             x_valid_r;
  val16_t [7:0]     x_r;
  logic [4:0]       x_k0_r;
  logic             x_first_r;
  logic             x_last_r;
  logic [2:0]       x_log2_r;
  xform_e           x_mode_r;
  logic [3:0]       x_shift_r;
  logic [TAG_W-1:0] x_tag_r;

  // products
  logic             p_valid_r;
  prod_t [7:0][15:0] prod_r;
  prod_t [7:0][15:0] prod_nxt;
  logic [1:0]       p_k0_r;
  logic             p_first_r;
  logic             p_last_r;
  logic [2:0]       p_log2_r;
  xform_e           p_mode_r;
  logic [3:0]       p_shift_r;
  logic [TAG_W-1:0] p_tag_r;

  // accumulators: even and odd input rows kept apart for the mirrored outputs
  acc_t [15:0]      acc_even_r;
  acc_t [15:0]      acc_odd_r;
  acc_t [15:0]      acc_even_nxt;
  acc_t [15:0]      acc_odd_nxt;
  logic             a_done_r;
  logic [2:0]       a_log2_r;
  xform_e           a_mode_r;
  logic [3:0]       a_shift_r;
  logic [TAG_W-1:0] a_tag_r;

  // results and drain
  acc_t [31:0]      res_r;
  acc_t [31:0]      res_nxt;
  logic             drain_active_r;
  logic             drain_active_nxt;
  logic [1:0]       drain_beat_r;
  logic [1:0]       drain_beat_nxt;
  logic [1:0]       drain_beats_r;
  logic [3:0]       d_shift_r;
  logic [TAG_W-1:0] d_tag_r;

  // control pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_valid_r      <= 1'b0;
      p_valid_r      <= 1'b0;
      a_done_r       <= 1'b0;
      drain_active_r <= 1'b0;
      drain_beat_r   <= '0;
    end else begin
      x_valid_r      <= i_valid;
      p_valid_r      <= x_valid_r;
      a_done_r       <= p_valid_r && p_last_r;
      drain_active_r <= drain_active_nxt;
      drain_beat_r   <= drain_beat_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      x_r       <= i_x;
      x_k0_r    <= i_k0;
      x_first_r <= i_first;
      x_last_r  <= i_last;
      x_log2_r  <= i_log2;
      x_mode_r  <= i_mode;
      x_shift_r <= i_shift;
      x_tag_r   <= i_tag;
    end
  end

  // multiply by the transform matrix rows of this beat; a 4x4 beat holds two vectors, inputs 4 to 7
  // being the second one, whose products go to columns 8 to 11
  always_comb begin
    logic [4:0] row;
    logic [4:0] scaled_row;
    logic signed [COEF_W-1:0] coef;
    logic       pair;
    pair = x_log2_r == 3'd2;
    for (int i = 0; i < 8; i++) begin
      row = pair ? 5'(i % 4) : x_k0_r + 5'(i);
      case (x_log2_r)
        3'd2:    scaled_row = row << 3;
        3'd3:    scaled_row = row << 2;
        3'd4:    scaled_row = row << 1;
        default: scaled_row = row;
      endcase
      for (int n = 0; n < 16; n++) begin
        if (pair) begin
          if (n / 8 != i / 4 || n % 8 >= 4) begin
            coef = '0;
          end else if (x_mode_r == XFORM_DST) begin
            coef = DST_TABLE[row[1:0]][n % 4];
          end else begin
            coef = DCT_TABLE[scaled_row][n % 4];
          end
        end else if (x_mode_r == XFORM_DST) begin
          coef = '0;
        end else begin
          coef = DCT_TABLE[scaled_row][n];
        end
        prod_nxt[i][n] = PROD_W'(x_r[i] * coef);
      end
      // identity rows bypass the matrix: x * 128 rides in product column 0
      if (x_mode_r == XFORM_IDENT) begin
        for (int n = 0; n < 16; n++) begin
          prod_nxt[i][n] = n == 0 ? PROD_W'(prod_t'(x_r[i]) <<< 7) : '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (x_valid_r) begin
      prod_r    <= prod_nxt;
      p_k0_r    <= x_k0_r[4:3];
      p_first_r <= x_first_r;
      p_last_r  <= x_last_r;
      p_log2_r  <= x_log2_r;
      p_mode_r  <= x_mode_r;
      p_shift_r <= x_shift_r;
      p_tag_r   <= x_tag_r;
    end
  end

  // accumulate
  always_comb begin
    acc_t sum_even;
    acc_t sum_odd;
    acc_even_nxt = acc_even_r;
    acc_odd_nxt  = acc_odd_r;
    for (int n = 0; n < 16; n++) begin
      sum_even = ACC_W'(prod_r[0][n]) + ACC_W'(prod_r[2][n]) + ACC_W'(prod_r[4][n]) + ACC_W'(prod_r[6][n]);
      sum_odd  = ACC_W'(prod_r[1][n]) + ACC_W'(prod_r[3][n]) + ACC_W'(prod_r[5][n]) + ACC_W'(prod_r[7][n]);
      if (p_mode_r == XFORM_IDENT) begin
        if (p_k0_r[0] == n[3]) begin
          if (!p_k0_r[1]) begin
            acc_even_nxt[n] = ACC_W'(prod_r[n[2:0]][0]);
          end else begin
            acc_odd_nxt[n] = ACC_W'(prod_r[n[2:0]][0]);
          end
        end
      end else if (p_first_r) begin
        acc_even_nxt[n] = sum_even;
        acc_odd_nxt[n]  = sum_odd;
      end else begin
        acc_even_nxt[n] = acc_even_r[n] + sum_even;
        acc_odd_nxt[n]  = acc_odd_r[n] + sum_odd;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (p_valid_r) begin
      acc_even_r <= acc_even_nxt;
      acc_odd_r  <= acc_odd_nxt;
      a_log2_r   <= p_log2_r;
      a_mode_r   <= p_mode_r;
      a_shift_r  <= p_shift_r;
      a_tag_r    <= p_tag_r;
    end
  end

  // combine even and odd halves into the outputs
  always_comb begin
    for (int n = 0; n < 32; n++) begin
      res_nxt[n] = '0;
      case (a_mode_r)
        XFORM_IDENT: begin
          res_nxt[n] = n < 16 ? acc_even_r[n % 16] : acc_odd_r[n % 16];
        end
        XFORM_DST: begin
          if (n < 8) begin
            res_nxt[n] = acc_even_r[(n / 4) * 8 + n % 4] + acc_odd_r[(n / 4) * 8 + n % 4];
          end
        end
        default: begin
          // two 4-point vectors: outputs 0 to 3 from columns 0 to 1, outputs 4 to 7 from columns 8 to 9
          if (a_log2_r == 3'd2 && n < 8) begin
            if (n % 4 < 2) begin
              res_nxt[n] = acc_even_r[(n / 4) * 8 + n % 4] + acc_odd_r[(n / 4) * 8 + n % 4];
            end else begin
              res_nxt[n] = acc_even_r[(n / 4) * 8 + 3 - n % 4] - acc_odd_r[(n / 4) * 8 + 3 - n % 4];
            end
          end
          for (int size_log2 = 3; size_log2 <= 5; size_log2++) begin
            if (int'(a_log2_r) == size_log2) begin
              if (n < (1 << (size_log2 - 1))) begin
                res_nxt[n] = acc_even_r[n % 16] + acc_odd_r[n % 16];
              end else if (n < (1 << size_log2)) begin
                res_nxt[n] = acc_even_r[((1 << size_log2) - 1 - n) % 16] - acc_odd_r[((1 << size_log2) - 1 - n) % 16];
              end
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_done_r) begin
      res_r         <= res_nxt;
      d_shift_r     <= a_shift_r;
      d_tag_r       <= a_tag_r;
      drain_beats_r <= a_log2_r <= 3'd3 ? 2'd0 : 2'((1 << (int'(a_log2_r) - 3)) - 1);
    end
  end

  // drain eight results a cycle
  always_comb begin
    drain_active_nxt = drain_active_r;
    drain_beat_nxt   = drain_beat_r;
    if (drain_active_r) begin
      if (drain_beat_r == drain_beats_r) begin
        drain_active_nxt = 1'b0;
        drain_beat_nxt   = '0;
      end else begin
        drain_beat_nxt = drain_beat_r + 1'b1;
      end
    end
    if (a_done_r) begin
      drain_active_nxt = 1'b1;
      drain_beat_nxt   = '0;
    end
  end

  always_comb begin
    acc_t value;
    acc_t rounded;
    for (int i = 0; i < 8; i++) begin
      value   = res_r[{drain_beat_r, 3'(i)}];
      rounded = (value + (ACC_W'(1) << (d_shift_r - 4'd1))) >>> d_shift_r;
      if (rounded > ACC_W'(32767)) begin
        o_y[i] = 16'sd32767;
      end else if (rounded < -ACC_W'(32768)) begin
        o_y[i] = -16'sd32768;
      end else begin
        o_y[i] = rounded[15:0];
      end
    end
  end

  assign o_valid = drain_active_r;
  assign o_beat  = drain_beat_r;
  assign o_last  = drain_active_r && drain_beat_r == drain_beats_r;
  assign o_tag   = d_tag_r;

`ifndef SYNTHESIS
  // a new vector may complete only once the previous one has drained
  property p_no_drain_overrun;
    @(posedge i_clk) disable iff (!i_rst_n) a_done_r |-> (!drain_active_r || o_last);
  endproperty
  assert property (p_no_drain_overrun);

  property p_shift_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_shift >= 4'd7 && i_log2 >= 3'd2 && i_log2 <= 3'd5);
  endproperty
  assert property (p_shift_range);
`endif

endmodule
