package nv_dbf_pkg;

  import nv_pkg::*;

  // dbk stream beats (nv_pkg::dbk_rec_t.beat_kind) of K_DATA records
  typedef enum logic [1:0] {
    DBK_SAMPLES = 2'd0,
    DBK_CTB     = 2'd1,
    DBK_MASK    = 2'd2
  } dbk_beat_e;

  // SAO and boundary information of the CTB named by the K_CTU record ahead of it
  typedef struct packed {
    logic                 concealed;
    logic                 lf_across_slices;
    logic [8:0]           tile_idx;
    ctb_addr_t            slice_addr_rs;
    sao_param_t           sao;
  } dbk_ctb_t;

  // 8x8 blocks of the CTB that SAO leaves alone (PCM with the loop filter off, transquant bypass),
  // bit 8 * row + column
  typedef struct packed {
    logic [63:0]          keep;
  } dbk_mask_t;

  // deblocked samples of one row segment: luma, or interleaved Cb and Cr (x counts chroma samples,
  // sample 0 is Cb at x, sample 1 Cr at x, and so on)
  typedef struct packed {
    logic                 chroma;
    logic [X_W-1:0]       x;
    logic [Y_W-1:0]       y;
    logic [3:0]           count;
    sample_t [7:0]        sample;
  } dbk_samples_t;

  // edge parameters of one 4-sample segment, derived per segment and stored for deferred ones
  typedef struct packed {
    logic [1:0]           bs;
    logic signed [6:0]    qp_avg;
    logic signed [3:0]    beta_offset_div2;
    logic signed [3:0]    tc_offset_div2;
    logic                 keep_p;
    logic                 keep_q;
  } seg_param_t;

  // side information of an 8x8 block on a CTB boundary, kept for the neighbouring CTB
  typedef struct packed {
    logic [QP_W-1:0]      qp;
    logic                 intra;
    logic                 keep;
    logic                 concealed;
    logic [1:0]           cbf;
  } side_t;

  // column memory entry: the right 8x8 column of a CTB and its deferred horizontal segment
  typedef struct packed {
    side_t                side;
    seg_param_t           deferred;
  } column_entry_t;

  localparam int unsigned LUMA_WORD_W   = 4 * SAMPLE_W;
  localparam int unsigned CHROMA_WORD_W = 8 * SAMPLE_W;

  typedef logic [LUMA_WORD_W-1:0]   luma_word_t;
  typedef logic [CHROMA_WORD_W-1:0] chroma_word_t;

  // beta' of the standard's Table 8-12, for Q in 0..51
  function automatic logic [6:0] beta_table(input logic [5:0] q);
    logic [6:0] value;
    if (q < 6'd16) begin
      value = 7'd0;
    end else if (q < 6'd29) begin
      value = 7'(q) - 7'd10;
    end else begin
      value = 7'((int'(q) - 29) * 2 + 20);
    end
    return value;
  endfunction

  // tC' of the standard's Table 8-12, for Q in 0..53
  function automatic logic [4:0] tc_table(input logic [5:0] q);
    logic [4:0] value;
    case (q)
      6'd18, 6'd19, 6'd20, 6'd21, 6'd22, 6'd23, 6'd24, 6'd25, 6'd26: value = 5'd1;
      6'd27, 6'd28, 6'd29, 6'd30: value = 5'd2;
      6'd31, 6'd32, 6'd33, 6'd34: value = 5'd3;
      6'd35, 6'd36, 6'd37: value = 5'd4;
      6'd38, 6'd39: value = 5'd5;
      6'd40, 6'd41: value = 5'd6;
      6'd42: value = 5'd7;
      6'd43: value = 5'd8;
      6'd44: value = 5'd9;
      6'd45: value = 5'd10;
      6'd46: value = 5'd11;
      6'd47: value = 5'd13;
      6'd48: value = 5'd14;
      6'd49: value = 5'd16;
      6'd50: value = 5'd18;
      6'd51: value = 5'd20;
      6'd52: value = 5'd22;
      6'd53: value = 5'd24;
      default: value = 5'd0;
    endcase
    return value;
  endfunction

  // QpC of the standard's Table 8-10 (4:2:0); qPi may be negative with a negative chroma offset
  function automatic logic signed [7:0] chroma_qp(input logic signed [7:0] qpi);
    logic signed [7:0] value;
    if (qpi < 8'sd30) begin
      value = qpi;
    end else if (qpi > 8'sd43) begin
      value = qpi - 8'sd6;
    end else begin
      case (qpi)
        8'sd30: value = 8'sd29;
        8'sd31: value = 8'sd30;
        8'sd32: value = 8'sd31;
        8'sd33: value = 8'sd32;
        8'sd34, 8'sd35: value = 8'sd33;
        8'sd36, 8'sd37: value = 8'sd34;
        8'sd38, 8'sd39: value = 8'sd35;
        8'sd40, 8'sd41: value = 8'sd36;
        default: value = 8'sd37;
      endcase
    end
    return value;
  endfunction

  // clip a signed table index into 0..limit
  function automatic logic [5:0] clip_index(input logic signed [8:0] value, input logic [5:0] limit);
    logic [5:0] result;
    if (value < 9'sd0) begin
      result = 6'd0;
    end else if (value > $signed({3'b000, limit})) begin
      result = limit;
    end else begin
      result = 6'(value);
    end
    return result;
  endfunction

  // edge and block maps of one CTB: 8x8 blocks and 4x4 blocks in raster order, edge bit 16 * line + segment
  typedef struct packed {
    logic [63:0][QP_W-1:0] qp;
    logic [63:0]           intra;
    logic [63:0]           keep;
    logic [255:0]          cbf;
    logic [127:0]          v_tu;
    logic [127:0]          h_tu;
    logic [127:0]          v_pu;
    logic [127:0]          v_mv;
    logic [127:0]          h_pu;
    logic [127:0]          h_mv;
  } map_t;

  // the CTU's picture and slice records as they stood at its K_CTU; the engine and the output read some fields
  typedef struct packed {
    ctu_info_t             info;
    sao_param_t            sao;
    pic_param_t            pic;
    slice_param_t          slice;
    logic                  tile_right;
  } ctu_ctx_t;

  // commands from the collector to the output, in stream order
  typedef enum logic [1:0] {
    CMD_PIC      = 2'd0,
    CMD_CTU      = 2'd1,
    CMD_PIC_END  = 2'd2
  } cmd_kind_e;

  typedef struct packed {
    cmd_kind_e             kind;
    logic                  set;
    param_beat_t           beat;
  } cmd_t;

  // picture store: the parameter beats of two pictures, so that the collector takes the next picture's
  // records while the output still writes the last CTBs of the previous one
  localparam int unsigned PIC_STORE_AW    = $clog2(2 * PIC_PARAM_BEATS);
  localparam int unsigned PIC_STORE_DEPTH = 1 << PIC_STORE_AW;

  function automatic logic [PIC_STORE_AW-1:0] pic_store_addr(input logic slot, input logic [PIC_STORE_AW-1:0] index);
    return PIC_STORE_AW'(slot) * PIC_STORE_AW'(PIC_PARAM_BEATS) + index;
  endfunction

  // bank of a working-store word: luma rows are spread so that 4 rows of two words, and 8 rows of one
  // word, fall in 8 different banks
  localparam int unsigned LUMA_WORDS_PER_ROW   = 17;
  localparam int unsigned LUMA_BANK_DEPTH      = 9 * LUMA_WORDS_PER_ROW;
  localparam int unsigned CHROMA_WORDS_PER_ROW = 9;
  localparam int unsigned CHROMA_BANK_DEPTH    = 9 * 5;

  function automatic logic [2:0] luma_bank(input logic [2:0] row_low, input logic word_odd);
    return row_low + {word_odd, 2'b00};
  endfunction

  function automatic logic [7:0] luma_addr(input logic [6:0] row, input logic [4:0] word);
    return 8'(row >> 3) * 8'(LUMA_WORDS_PER_ROW) + 8'(word);
  endfunction

  function automatic logic [2:0] chroma_bank(input logic [1:0] row_low, input logic word_odd);
    return {row_low, word_odd};
  endfunction

  function automatic logic [5:0] chroma_addr(input logic [5:0] row, input logic [3:0] word);
    return 6'(row >> 2) * 6'd5 + 6'(word >> 1);
  endfunction

  // word of a given row and word index among the eight bank outputs
  function automatic luma_word_t luma_pick(input luma_word_t [7:0] data, input logic [2:0] row_low,
                                           input logic word_odd);
    return data[luma_bank(row_low, word_odd)];
  endfunction

  function automatic chroma_word_t chroma_pick(input chroma_word_t [7:0] data, input logic [1:0] row_low,
                                               input logic word_odd);
    return data[chroma_bank(row_low, word_odd)];
  endfunction

  // segment parameters of the engine; the maps and context are passed whole and each derivation reads the
  // fields of its own direction
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic seg_param_t vertical_param(input logic [2:0] column, input logic [3:0] segment,
                                                input map_t map, input ctu_ctx_t ctx,
                                                input column_entry_t [7:0] left, input logic [Y_W-1:0] top);
    seg_param_t   param;
    logic [5:0]   block_q;
    logic [5:0]   block_p;
    logic [QP_W-1:0] qp_p;
    logic         intra_p;
    logic         keep_p;
    logic         cbf_p;
    logic         concealed_p;
    logic         boundary;
    logic         edge_here;
    logic         enabled;
    logic         intra_q;
    logic         cbf_q;
    block_q  = {segment[3:1], column};
    block_p  = {segment[3:1], column - 3'd1};
    boundary = column == 3'd0;
    if (boundary) begin
      qp_p        = left[segment[3:1]].side.qp;
      intra_p     = left[segment[3:1]].side.intra;
      keep_p      = left[segment[3:1]].side.keep;
      cbf_p       = left[segment[3:1]].side.cbf[segment[0]];
      concealed_p = left[segment[3:1]].side.concealed;
    end else begin
      qp_p        = map.qp[block_p];
      intra_p     = map.intra[block_p];
      keep_p      = map.keep[block_p];
      cbf_p       = map.cbf[{segment, column - 3'd1, 1'b1}];
      concealed_p = 1'b0;
    end
    intra_q   = map.intra[block_q];
    cbf_q     = map.cbf[{segment, column, 1'b0}];
    edge_here = boundary || map.v_tu[{column, segment}] || map.v_pu[{column, segment}];
    enabled   = !ctx.slice.deblocking_disabled && !ctx.info.concealed
                && (!boundary || (ctx.info.filter_left && !concealed_p))
                && 13'(top) + 13'({segment, 2'b00}) < 13'(ctx.pic.height);
    param.bs  = !enabled || !edge_here ? 2'd0
              : (intra_p || intra_q) ? 2'd2
              : ((boundary || map.v_tu[{column, segment}]) && (cbf_p || cbf_q)) ? 2'd1
              : map.v_mv[{column, segment}] ? 2'd1 : 2'd0;
    param.qp_avg           = 7'((8'(signed'(qp_p)) + 8'(signed'(map.qp[block_q])) + 8'sd1) >>> 1);
    param.beta_offset_div2 = ctx.slice.beta_offset_div2;
    param.tc_offset_div2   = ctx.slice.tc_offset_div2;
    param.keep_p           = keep_p;
    param.keep_q           = map.keep[block_q];
    return param;
  endfunction

  // group is the CTB's 4-column group (0 .. size/4 - 1)
  function automatic seg_param_t horizontal_param(input logic [2:0] line, input logic [3:0] group,
                                                  input map_t map, input ctu_ctx_t ctx,
                                                  input side_t [7:0] above, input logic [X_W-1:0] left_x);
    seg_param_t   param;
    logic [5:0]   block_q;
    logic [5:0]   block_p;
    logic [QP_W-1:0] qp_p;
    logic         intra_p;
    logic         keep_p;
    logic         cbf_p;
    logic         concealed_p;
    logic         boundary;
    logic         edge_here;
    logic         enabled;
    logic         intra_q;
    logic         cbf_q;
    block_q  = {line, group[3:1]};
    block_p  = {line - 3'd1, group[3:1]};
    boundary = line == 3'd0;
    if (boundary) begin
      qp_p        = above[group[3:1]].qp;
      intra_p     = above[group[3:1]].intra;
      keep_p      = above[group[3:1]].keep;
      cbf_p       = above[group[3:1]].cbf[group[0]];
      concealed_p = above[group[3:1]].concealed;
    end else begin
      qp_p        = map.qp[block_p];
      intra_p     = map.intra[block_p];
      keep_p      = map.keep[block_p];
      cbf_p       = map.cbf[{line - 3'd1, 1'b1, group}];
      concealed_p = 1'b0;
    end
    intra_q   = map.intra[block_q];
    cbf_q     = map.cbf[{line, 1'b0, group}];
    edge_here = boundary || map.h_tu[{line, group}] || map.h_pu[{line, group}];
    enabled   = !ctx.slice.deblocking_disabled && !ctx.info.concealed
                && (!boundary || (ctx.info.filter_top && !concealed_p))
                && 14'(left_x) + 14'({group, 2'b00}) < 14'(ctx.pic.width);
    param.bs  = !enabled || !edge_here ? 2'd0
              : (intra_p || intra_q) ? 2'd2
              : ((boundary || map.h_tu[{line, group}]) && (cbf_p || cbf_q)) ? 2'd1
              : map.h_mv[{line, group}] ? 2'd1 : 2'd0;
    param.qp_avg           = 7'((8'(signed'(qp_p)) + 8'(signed'(map.qp[block_q])) + 8'sd1) >>> 1);
    param.beta_offset_div2 = ctx.slice.beta_offset_div2;
    param.tc_offset_div2   = ctx.slice.tc_offset_div2;
    param.keep_p           = keep_p;
    param.keep_q           = map.keep[block_q];
    return param;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
