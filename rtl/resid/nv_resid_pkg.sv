package nv_resid_pkg;

  // scan tables carry a fourth, unused pattern so that a 2-bit index never leaves them
  localparam int unsigned NUM_SCANS     = 4;
  localparam int unsigned MAX_GROUPS    = 64;
  localparam int unsigned GROUP_IDX_W   = 6;
  localparam int unsigned NUM_BANKS     = 2;
  localparam int unsigned LEVEL_W       = 17;
  localparam int unsigned PREFIX_MAX    = 18;
  localparam int unsigned RICE_MAX      = 4;
  localparam int unsigned GT1_MAX       = 8;

  typedef enum logic [1:0] {
    SCAN_DIAG  = 2'd0,
    SCAN_HORIZ = 2'd1,
    SCAN_VERT  = 2'd2
  } scan_e;

  // error detail codes carried in err_event_t.detail
  localparam logic [7:0] DETAIL_LAST_POSITION = 8'd1;
  localparam logic [7:0] DETAIL_LEVEL_PREFIX  = 8'd2;
  localparam logic [7:0] DETAIL_LEVEL_RANGE   = 8'd3;

  // one coefficient group as stored between parse and output
  typedef struct packed {
    logic [2:0]                    group_x;
    logic [2:0]                    group_y;
    nv_pkg::coeff_t [15:0]         coeff;
  } group_t;

  // scan position k of 6.5.3 to 6.5.5 in a square of 2^log2 sides, as 8 * y + x
  function automatic int scan_entry(input int log2, input int scan, input int k);
    int size;
    int i;
    int x;
    int y;
    int r;
    size = 1 << log2;
    r = 0;
    if (scan == 1) begin
      r = 8 * (k / size) + k % size;
    end else if (scan == 2) begin
      r = 8 * (k % size) + k / size;
    end else begin
      i = 0;
      x = 0;
      y = 0;
      while (i < size * size) begin
        while (y >= 0) begin
          if (x < size && y < size) begin
            if (i == k) begin
              r = 8 * y + x;
            end
            i++;
          end
          y--;
          x++;
        end
        y = x;
        x = 0;
      end
    end
    return r;
  endfunction

  // positions inside a 4x4 sub-block per scan, {y[1:0], x[1:0]}, and the inverse
  typedef logic [NUM_SCANS-1:0][15:0][3:0] pos_table_t;

  function automatic pos_table_t make_pos_table(input bit inverse);
    pos_table_t t;
    int e;
    t = '0;
    for (int scan = 0; scan < NUM_SCANS; scan++) begin
      for (int k = 0; k < 16; k++) begin
        e = scan_entry(2, scan == 3 ? 0 : scan, k);
        if (inverse) begin
          t[scan][4 * (e / 8) + e % 8] = 4'(k);
        end else begin
          t[scan][k] = 4'(4 * (e / 8) + e % 8);
        end
      end
    end
    return t;
  endfunction

  localparam pos_table_t POS4       = make_pos_table(1'b0);
  localparam pos_table_t POS4_INDEX = make_pos_table(1'b1);

  // sub-block grids of 1x1, 2x2, 4x4 and 8x8 for transform sizes 4 to 32, {y, x}, and the inverse
  typedef logic [3:0][NUM_SCANS-1:0][MAX_GROUPS-1:0][5:0] grid_table_t;

  function automatic grid_table_t make_grid_table(input bit inverse);
    grid_table_t t;
    int e;
    t = '0;
    for (int l = 0; l < 4; l++) begin
      for (int scan = 0; scan < NUM_SCANS; scan++) begin
        for (int k = 0; k < (1 << (2 * l)); k++) begin
          e = scan_entry(l, scan == 3 ? 0 : scan, k);
          if (inverse) begin
            t[l][scan][e] = 6'(k);
          end else begin
            t[l][scan][k] = 6'(e);
          end
        end
      end
    end
    return t;
  endfunction

  localparam grid_table_t GRID       = make_grid_table(1'b0);
  localparam grid_table_t GRID_INDEX = make_grid_table(1'b1);

  // ctxIdxMap of 9.3.4.2.5 for 4x4 blocks
  localparam logic [3:0] SIG_CTX_4X4 [16] = '{
    4'd0, 4'd1, 4'd4, 4'd5, 4'd2, 4'd3, 4'd4, 4'd5,
    4'd6, 4'd6, 4'd8, 4'd8, 4'd7, 4'd7, 4'd8, 4'd8
  };

  // sig_coeff_flag context increment of 9.3.4.2.5; pos is the raster position {y, x} in the sub-block
  function automatic logic [5:0] sig_ctx_inc(input logic [2:0] log2_size,
                                             input logic       chroma,
                                             input scan_e      scan,
                                             input logic [2:0] group_x,
                                             input logic [2:0] group_y,
                                             input logic [3:0] pos,
                                             input logic [1:0] prev_csbf);
    logic [1:0] xp;
    logic [1:0] yp;
    logic [5:0] sig_ctx;
    xp = pos[1:0];
    yp = pos[3:2];
    if (log2_size == 3'd2) begin
      sig_ctx = 6'(SIG_CTX_4X4[pos]);
    end else if (group_x == '0 && group_y == '0 && pos == '0) begin
      sig_ctx = '0;
    end else begin
      unique case (prev_csbf)
        2'd0: sig_ctx = ({1'b0, xp} + {1'b0, yp} == 3'd0) ? 6'd2 : ({1'b0, xp} + {1'b0, yp} < 3'd3) ? 6'd1 : 6'd0;
        2'd1: sig_ctx = (yp == 2'd0) ? 6'd2 : (yp == 2'd1) ? 6'd1 : 6'd0;
        2'd2: sig_ctx = (xp == 2'd0) ? 6'd2 : (xp == 2'd1) ? 6'd1 : 6'd0;
        default: sig_ctx = 6'd2;
      endcase
      if (!chroma) begin
        if (group_x != '0 || group_y != '0) begin
          sig_ctx = sig_ctx + 6'd3;
        end
        if (log2_size == 3'd3) begin
          sig_ctx = sig_ctx + (scan == SCAN_DIAG ? 6'd9 : 6'd15);
        end else begin
          sig_ctx = sig_ctx + 6'd21;
        end
      end else begin
        sig_ctx = sig_ctx + (log2_size == 3'd3 ? 6'd9 : 6'd12);
      end
    end
    return chroma ? sig_ctx + 6'd27 : sig_ctx;
  endfunction

  // highest set bit of a mask below a limit: {found, index}
  function automatic logic [4:0] highest_below(input logic [15:0] mask, input logic [4:0] limit);
    logic [4:0] r;
    r = '0;
    for (int k = 0; k < 16; k++) begin
      if (mask[k] && 5'(k) < limit) begin
        r = {1'b1, 4'(k)};
      end
    end
    return r;
  endfunction

  // index of the highest set bit of a mask below a limit, 0 when none
  function automatic logic [3:0] highest_index(input logic [15:0] mask, input logic [4:0] limit);
    logic [3:0] r;
    r = '0;
    for (int k = 0; k < 16; k++) begin
      if (mask[k] && 5'(k) < limit) begin
        r = 4'(k);
      end
    end
    return r;
  endfunction

  // index of the lowest set bit of a mask, 0 when none
  function automatic logic [3:0] lowest_index(input logic [15:0] mask);
    logic [3:0] r;
    r = '0;
    for (int k = 15; k >= 0; k--) begin
      if (mask[k]) begin
        r = 4'(k);
      end
    end
    return r;
  endfunction

  function automatic logic [4:0] count_ones(input logic [15:0] mask);
    logic [4:0] c;
    c = '0;
    for (int k = 0; k < 16; k++) begin
      c = c + 5'(mask[k]);
    end
    return c;
  endfunction

  // last_sig_coeff prefix context increment of 9.3.4.2.3
  function automatic logic [4:0] last_ctx_inc(input logic [2:0] log2_size,
                                              input logic       chroma,
                                              input logic [3:0] bin_idx);
    logic [4:0] ctx_offset;
    logic [1:0] ctx_shift;
    if (!chroma) begin
      ctx_offset = 5'(3 * (int'(log2_size) - 2) + ((int'(log2_size) - 1) >> 2));
      ctx_shift  = 2'((int'(log2_size) + 1) >> 2);
    end else begin
      ctx_offset = 5'd15;
      ctx_shift  = 2'(int'(log2_size) - 2);
    end
    return ctx_offset + 5'(bin_idx >> ctx_shift);
  endfunction

  // states of the block parse
  typedef enum logic [4:0] {
    P_IDLE,
    P_TS,
    P_LAST_X,
    P_LAST_Y,
    P_SUFFIX_X,
    P_SUFFIX_Y,
    P_LOCATE,
    P_SB_START,
    P_CSBF,
    P_SIG,
    P_GT1_START,
    P_GT1,
    P_GT2,
    P_SIGN,
    P_REM_PREFIX,
    P_REM_SETUP,
    P_REM_SUFFIX,
    P_REM_DRAIN,
    P_GROUP_END,
    P_TU_END
  } parse_state_e;

  localparam int unsigned REM_SUFFIX_W = 20;

  // registers of the block parse
  typedef struct packed {
    parse_state_e                state;
    nv_pkg::bin_req_t            req;
    nv_pkg::tu_cmd_t             cmd;
    logic                        bank;
    logic                        chroma;
    scan_e                       scan;
    logic                        ts;
    logic [3:0]                  bin_idx;
    logic [3:0]                  prefix_x;
    logic [3:0]                  prefix_y;
    logic [2:0]                  suffix_x;
    logic [2:0]                  suffix_y;
    logic [5:0]                  sb;
    logic [63:0]                 csbf;
    logic [3:0]                  n;
    logic [15:0]                 sig;
    logic                        infer_dc;
    logic [1:0]                  c1;
    logic [1:0]                  ctx_set;
    logic [3:0]                  gt1_left;
    logic [3:0]                  pos;
    logic [15:0]                 gt1;
    logic                        g1_found;
    logic [3:0]                  g1_pos;
    logic                        gt2;
    logic                        hidden;
    logic [15:0]                 signs;
    logic [4:0]                  sign_left;
    logic [15:0]                 need;
    logic [15:0][LEVEL_W-1:0]    abs;
    logic [2:0]                  rice;
    logic [4:0]                  prefix;
    logic [REM_SUFFIX_W-1:0]     suffix;
    logic [4:0]                  left;
    logic                        commit;
    logic [3:0]                  commit_pos;
    logic [4:0]                  commit_prefix;
    logic [REM_SUFFIX_W-1:0]     commit_suffix;
    logic                        commit_sat;
    logic [GROUP_IDX_W:0]        groups;
    logic                        err_seen;
    logic                        bins_done;
    logic                        err_valid;
    logic [7:0]                  err_detail;
    nv_pkg::err_class_e          err_class;
    logic [nv_pkg::BITPOS_W-1:0] bit_pos;
    logic [nv_pkg::BITPOS_W-1:0] err_bit_pos;
  } parse_t;

  // requests of the block parse
  function automatic nv_pkg::bin_req_t regular(input logic [nv_pkg::CTX_IDX_W-1:0] ctx);
    nv_pkg::bin_req_t r;
    r       = '0;
    r.valid = 1'b1;
    r.op    = nv_pkg::BIN_REGULAR;
    r.ctx   = ctx;
    r.count = 5'd1;
    return r;
  endfunction

  function automatic nv_pkg::bin_req_t bypass(input nv_pkg::bin_op_e op, input logic [4:0] count);
    nv_pkg::bin_req_t r;
    r       = '0;
    r.valid = 1'b1;
    r.op    = op;
    r.count = count;
    return r;
  endfunction

  function automatic logic [4:0] at_most_four(input logic [4:0] count);
    return count > 5'd4 ? 5'd4 : count;
  endfunction

  function automatic logic [nv_pkg::CTX_IDX_W-1:0] gt1_ctx(input logic chroma, input logic [1:0] set,
                                                           input logic [1:0] g);
    return nv_pkg::CTX_IDX_W'(nv_pkg::CTX_GREATER1) + (chroma ? nv_pkg::CTX_IDX_W'(16) : '0) +
           nv_pkg::CTX_IDX_W'({set, g});
  endfunction

  // transform block size as the parse uses it, 4x4 to 32x32
  function automatic logic [2:0] block_log2(input logic [2:0] log2_size);
    return log2_size < 3'd2 ? 3'd2 : (log2_size > 3'd5 ? 3'd5 : log2_size);
  endfunction

  // scan pattern of 7.4.9.11
  function automatic scan_e cmd_scan(input logic intra, input logic [2:0] log2_size, input logic luma,
                                     input logic [5:0] intra_mode);
    if (intra && (log2_size == 3'd2 || (log2_size == 3'd3 && luma))) begin
      if (intra_mode >= 6'd6 && intra_mode <= 6'd14) begin
        return SCAN_VERT;
      end else if (intra_mode >= 6'd22 && intra_mode <= 6'd30) begin
        return SCAN_HORIZ;
      end
    end
    return SCAN_DIAG;
  endfunction

  // a block's start: its command, its bank and the request of transform_skip_flag or the first last-x bin
  function automatic parse_t block_start(input parse_t base, input nv_pkg::tu_cmd_t cmd, input logic bank,
                                         input logic ts_enabled);
    parse_t     n;
    logic [2:0] log2;
    logic       chroma;
    n           = base;
    log2        = block_log2(cmd.log2_size);
    chroma      = cmd.comp != nv_pkg::COMP_Y;
    n.cmd       = cmd;
    n.bank      = bank;
    n.chroma    = chroma;
    n.scan      = cmd_scan(cmd.intra, cmd.log2_size, !chroma, cmd.intra_mode);
    n.ts        = 1'b0;
    n.groups    = '0;
    n.err_seen  = 1'b0;
    n.bins_done = 1'b0;
    n.bin_idx   = '0;
    n.csbf      = '0;
    n.c1        = 2'd1;
    if (ts_enabled && !cmd.transquant_bypass && log2 == 3'd2) begin
      n.req   = regular(nv_pkg::CTX_IDX_W'(nv_pkg::CTX_TRANSFORM_SKIP) + nv_pkg::CTX_IDX_W'(chroma));
      n.state = P_TS;
    end else begin
      n.req   = regular(nv_pkg::CTX_IDX_W'(nv_pkg::CTX_LAST_X_PREFIX) +
                        nv_pkg::CTX_IDX_W'(last_ctx_inc(log2, chroma, 4'd0)));
      n.state = P_LAST_X;
    end
    return n;
  endfunction

endpackage
