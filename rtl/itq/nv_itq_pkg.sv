package nv_itq_pkg;

  localparam int unsigned ACC_W   = 30;
  localparam int unsigned PROD_W  = 25;
  localparam int unsigned COEF_W  = 8;

  typedef enum logic [1:0] {
    XFORM_DCT   = 2'd0,
    XFORM_DST   = 2'd1,
    XFORM_IDENT = 2'd2
  } xform_e;

  typedef logic signed [15:0] val16_t;

  localparam int unsigned COEF_SLOTS = 4;

  // what the passes need to know of a transformed block
  typedef struct packed {
    logic [2:0] log2;
    xform_e     mode;
    logic [3:0] row_shift;
  } tu_desc_t;

  // integer cosine of j*pi/64 as the 32-point matrix uses it, j = 0..32
  function automatic int cos64(input int j);
    case (j)
      0: return 64;   1: return 90;   2: return 90;   3: return 90;
      4: return 89;   5: return 88;   6: return 87;   7: return 85;
      8: return 83;   9: return 82;  10: return 80;  11: return 78;
      12: return 75; 13: return 73;  14: return 70;  15: return 67;
      16: return 64; 17: return 61;  18: return 57;  19: return 54;
      20: return 50; 21: return 46;  22: return 43;  23: return 38;
      24: return 36; 25: return 31;  26: return 25;  27: return 22;
      28: return 18; 29: return 13;  30: return 9;   31: return 4;
      default: return 0;
    endcase
  endfunction

  // transMatrix row k (frequency), column n (position) of the 32-point inverse transform
  function automatic int dct32(input int k, input int n);
    int angle;
    angle = ((2 * n + 1) * k) % 128;
    if (angle > 64) begin
      angle = 128 - angle;
    end
    if (angle > 32) begin
      return -cos64(64 - angle);
    end
    return cos64(angle);
  endfunction

  function automatic int dst4(input int k, input int n);
    case (k * 4 + n)
      0: return 29;   1: return 55;   2: return 74;   3: return 84;
      4: return 74;   5: return 74;   6: return 0;    7: return -74;
      8: return 84;   9: return -29; 10: return -74; 11: return 55;
      12: return 55; 13: return -84; 14: return 74;  15: return -29;
      default: return 0;
    endcase
  endfunction

  // raster index (y * size + x) of scan position i in the up-right diagonal scan
  function automatic logic [63:0][5:0] diag_scan(input int size);
    int i;
    int x;
    int y;
    logic [63:0][5:0] table_out;
    table_out = '0;
    i = 0;
    x = 0;
    y = 0;
    while (i < size * size) begin
      while (y >= 0) begin
        if (x < size && y < size) begin
          table_out[i] = 6'(y * size + x);
          i++;
        end
        y--;
        x++;
      end
      y = x;
      x = 0;
    end
    return table_out;
  endfunction

  // scan position of each raster index
  function automatic logic [63:0][5:0] diag_inverse(input int size);
    logic [63:0][5:0] forward;
    logic [63:0][5:0] table_out;
    forward = diag_scan(size);
    table_out = '0;
    for (int i = 0; i < size * size; i++) begin
      table_out[forward[i]] = 6'(i);
    end
    return table_out;
  endfunction

  localparam logic [63:0][5:0] DIAG4_INV = diag_inverse(4);
  localparam logic [63:0][5:0] DIAG8_INV = diag_inverse(8);

  function automatic logic [6:0] level_scale(input logic [2:0] rem);
    case (rem)
      3'd0: return 7'd40;
      3'd1: return 7'd45;
      3'd2: return 7'd51;
      3'd3: return 7'd57;
      3'd4: return 7'd64;
      default: return 7'd72;
    endcase
  endfunction

  // qp / 6 and qp % 6 for qp 0..127 by comparison, with no divider
  function automatic logic [4:0] qp_div6(input logic [6:0] qp);
    logic [4:0] quotient;
    quotient = '0;
    for (int d = 1; d < 22; d++) begin
      if (int'(qp) >= 6 * d) begin
        quotient = 5'(d);
      end
    end
    return quotient;
  endfunction

  function automatic logic [2:0] qp_mod6(input logic [6:0] qp);
    return 3'(qp - 7'(6 * int'(qp_div6(qp))));
  endfunction

endpackage
