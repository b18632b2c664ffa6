package nv_intra_pkg;

  // where a reference segment comes from
  typedef enum logic [2:0] {
    SRC_NONE   = 3'd0,
    SRC_CTB    = 3'd1,
    SRC_LEFT   = 3'd2,
    SRC_LINE   = 3'd3,
    SRC_CORNER = 3'd4
  } ref_src_e;

  typedef enum logic [1:0] {
    KIND_INTRA = 2'd0,
    KIND_INTER = 2'd1,
    KIND_PCM   = 2'd2
  } tu_kind_e;

  // a block on its way to reconstruction
  typedef struct packed {
    tu_kind_e       kind;
    nv_pkg::comp_e  plane;
    logic [5:0]     px;
    logic [5:0]     py;
    logic [2:0]     log2;
    logic           zero;
    logic [3:0]     depth;
  } recon_block_t;

  // a finished CTB or the end of a picture, for the output side
  typedef struct packed {
    logic               pic_end;
    logic               buffer;
    nv_pkg::ctu_info_t  info;
    logic [2:0]         log2_ctb;
    logic [6:0]         rows;
    logic [6:0]         columns;
  } out_cmd_t;

  // a read of four reference samples along the left column or the top row
  typedef struct packed {
    ref_src_e       src;
    nv_pkg::comp_e  plane;
    logic signed [7:0] x;
    logic signed [7:0] y;
    logic           column;
    logic [1:0]     lane;
    // lanes whose samples are forwarded, not read
    logic [3:0]     forwarded;
  } seg_req_t;

  function automatic int signed pred_angle(input int mode);
    case (mode)
      2: return 32;   3: return 26;   4: return 21;   5: return 17;
      6: return 13;   7: return 9;    8: return 5;    9: return 2;
      10: return 0;  11: return -2;  12: return -5;  13: return -9;
      14: return -13; 15: return -17; 16: return -21; 17: return -26;
      18: return -32; 19: return -26; 20: return -21; 21: return -17;
      22: return -13; 23: return -9;  24: return -5;  25: return -2;
      26: return 0;  27: return 2;   28: return 5;   29: return 9;
      30: return 13; 31: return 17;  32: return 21;  33: return 26;
      34: return 32;
      default: return 0;
    endcase
  endfunction

  // magnitude of invAngle for the modes with a negative angle
  function automatic int inv_angle(input int mode);
    case (mode)
      11, 25: return 4096;
      12, 24: return 1638;
      13, 23: return 910;
      14, 22: return 630;
      15, 21: return 482;
      16, 20: return 390;
      17, 19: return 315;
      18: return 256;
      default: return 0;
    endcase
  endfunction

  function automatic logic signed [6:0] angle_of(input logic [5:0] mode);
    logic signed [6:0] angle;
    angle = '0;
    for (int m = 2; m < 35; m++) begin
      if (int'(mode) == m) begin
        angle = 7'(pred_angle(m));
      end
    end
    return angle;
  endfunction

  function automatic logic [12:0] inv_angle_of(input logic [5:0] mode);
    logic [12:0] inv;
    inv = '0;
    for (int m = 11; m < 26; m++) begin
      if (int'(mode) == m) begin
        inv = 13'(inv_angle(m));
      end
    end
    return inv;
  endfunction

  // fields of a PRED_CU beat that the unit reads
  function automatic int cu_field_lsb(input nv_pkg::pred_cu_t mask);
    for (int i = 0; i < $bits(nv_pkg::pred_cu_t); i++) begin
      if (mask[i]) begin
        return i;
      end
    end
    return 0;
  endfunction

  typedef enum int {
    CU_X,
    CU_Y,
    CU_LOG2,
    CU_MODE
  } cu_field_e;

  function automatic nv_pkg::pred_cu_t cu_mask(input cu_field_e field);
    nv_pkg::pred_cu_t mask;
    mask = '0;
    case (field)
      CU_X:    mask.x = '1;
      CU_Y:    mask.y = '1;
      CU_LOG2: mask.log2_size = '1;
      default: mask.pred_mode = nv_pkg::pred_mode_e'('1);
    endcase
    return mask;
  endfunction

  localparam int unsigned LSB_CU_X    = cu_field_lsb(cu_mask(CU_X));
  localparam int unsigned LSB_CU_Y    = cu_field_lsb(cu_mask(CU_Y));
  localparam int unsigned LSB_CU_LOG2 = cu_field_lsb(cu_mask(CU_LOG2));
  localparam int unsigned LSB_CU_MODE = cu_field_lsb(cu_mask(CU_MODE));

endpackage
