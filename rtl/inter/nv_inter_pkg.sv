package nv_inter_pkg;

  import nv_pkg::*;

  // predSamples of a 10-bit reference reach 33,247 after both filter stages, so they need 17 bits
  localparam int unsigned INTER_W   = 17;
  // reference positions reach 2^13 samples beyond the picture
  localparam int unsigned POS_W     = 16;
  localparam int unsigned LANES     = 8;
  localparam int unsigned TAPS_IN   = 16;

  // prediction blocks
  localparam int unsigned BLOCK_W     = 32;
  localparam int unsigned BLOCK_H     = 16;
  localparam int unsigned BLOCK_SLOTS = 16;
  localparam int unsigned SLOT_IDX_W  = $clog2(BLOCK_SLOTS);

  // reference cache: 8 sets of 16 ways, a set per plane and low bit of tile y and tile x
  localparam int unsigned LINES        = 128;
  localparam int unsigned LINE_W       = $clog2(LINES);
  localparam int unsigned PLANE_LINES  = LINES / 2;
  localparam int unsigned PLINE_W      = $clog2(PLANE_LINES);
  localparam int unsigned WAYS         = 16;
  localparam int unsigned WAY_W        = $clog2(WAYS);
  localparam int unsigned SETS         = LINES / WAYS;
  localparam int unsigned SET_W        = $clog2(SETS);
  localparam int unsigned BANK_LINES   = 2 * WAYS;
  localparam int unsigned BANK_WORDS   = BANK_LINES * 8;
  localparam int unsigned BANK_ADDR_W  = $clog2(BANK_WORDS);
  localparam int unsigned TX_W         = 8;
  localparam int unsigned TY_W         = 9;
  localparam int unsigned LOCK_W       = 6;
  localparam int unsigned MAP_TILES    = 16;

  // a block locks at most 16 luma and 12 chroma lines a list, and at most four a list in one set
  localparam int unsigned FOOTPRINT_MAX = 56;
  localparam int unsigned SET_FOOTPRINT = 8;

  localparam int unsigned REF_IDS     = 8;
  localparam int unsigned ID_CREDITS  = 6;

  // PU buffers: a ring of 128 luma rows of 8 beats, each PU taking its height in rows
  localparam int unsigned FINAL_LUMA_DEPTH   = 1024;
  localparam int unsigned FINAL_CHROMA_DEPTH = 512;
  localparam int unsigned FIRST_LUMA_DEPTH   = 64;
  localparam int unsigned FIRST_CHROMA_DEPTH = 32;
  localparam int unsigned PU_ROWS            = FINAL_LUMA_DEPTH / 8;
  localparam int unsigned PU_ROW_W           = 11;
  localparam int unsigned PU_WINDOW          = 8;
  localparam int unsigned PU_SLOT_W          = $clog2(PU_WINDOW);

  typedef logic signed [INTER_W-1:0] inter_t;
  typedef inter_t [LANES-1:0]        inter_row_t;
  typedef logic [MAP_TILES-1:0][PLINE_W-1:0] line_map_t;

  // one list of a block as the lookup and the filters see it
  typedef struct packed {
    logic                    used;
    logic                    grey;
    pic_id_t                 pic_id;
    addr_t                   luma_base;
    addr_t                   chroma_base;
    pitch_t                  pitch;
    logic                    in_flight;
    job_t                    ref_job;
    mv_t                     mv;
  } block_list_t;

  // a prediction block of at most 32x16 luma samples of one PU, both lists
  typedef struct packed {
    logic                    release_rec;
    logic [4:0]              pu_seq;
    logic [4:0]              pu_base;
    logic [PU_ROW_W-1:0]     pu_end;
    logic                    last_of_pu;
    logic [5:0]              x;
    logic [5:0]              y;
    logic [5:0]              w;
    logic [4:0]              h;
    logic [X_W-1:0]          abs_x;
    logic [Y_W-1:0]          abs_y;
    logic [X_W-1:0]          width;
    logic [Y_W-1:0]          height;
    logic                    p010;
    logic [3:0]              bit_depth_luma;
    logic [3:0]              bit_depth_chroma;
    logic                    weighted;
    logic [2:0]              luma_denom;
    logic [2:0]              chroma_denom;
    weight_t                 weight_l0;
    weight_t                 weight_l1;
    block_list_t             l0;
    block_list_t             l1;
    job_t                    job;
    ctb_addr_t               slice_addr;
    ctb_addr_t               ctb_addr;
  } block_t;

  // footprint of one list in one plane, in tiles
  typedef struct packed {
    logic                    used;
    logic signed [POS_W-1:0] x0;
    logic signed [POS_W-1:0] y0;
    logic [TX_W-1:0]         tx0;
    logic [TY_W-1:0]         ty0;
    logic [1:0]              cols;
    logic [1:0]              rows;
  } footprint_t;

  // a filter job: one list of one block in one plane
  typedef struct packed {
    logic [SLOT_IDX_W-1:0]   slot;
    logic                    list;
    logic                    grey;
    logic                    bytes2;
    logic signed [POS_W-1:0] x0;
    logic signed [POS_W-1:0] y0;
    logic [X_W-1:0]          plane_w;
    logic [Y_W-1:0]          plane_h;
    logic [TX_W-1:0]         tx0;
    logic [TY_W-1:0]         ty0;
    logic [1:0]              cols;
    logic [4:0]              rows;
    logic [2:0]              strips;
    logic [5:0]              width;
    logic [2:0]              frac_x;
    logic [2:0]              frac_y;
    logic [3:0]              bit_depth;
  } filter_job_t;

  // what the weighting does with a filter job
  typedef struct packed {
    logic                    second;
    logic                    first;
    logic [PU_SLOT_W-1:0]    pu_slot;
    logic [6:0]              row0;
    logic [5:0]              x;
    logic [5:0]              y;
    logic                    plane_done;
    logic [4:0]              shift;
    logic [1:0][9:0]         weight_a;
    logic [1:0][9:0]         weight_b;
    logic [1:0][27:0]        round;
    logic [3:0]              bit_depth;
  } weigh_job_t;

  // a miss waiting for its read
  typedef struct packed {
    logic [LINE_W-1:0]       line;
    addr_t                   addr;
    logic                    in_flight;
    job_t                    ref_job;
    logic [Y_W+1:0]          rows_needed;
    job_t                    job;
    ctb_addr_t               slice_addr;
    ctb_addr_t               ctb_addr;
  } miss_t;

  // a read in flight on one of the reference IDs
  typedef struct packed {
    logic [LINE_W-1:0]       line;
    ctb_addr_t               slice_addr;
    ctb_addr_t               ctb_addr;
  } fill_t;

  function automatic logic signed [7:0] luma_tap(input logic [1:0] frac, input logic [2:0] t);
    logic signed [7:0] c [8];
    case (frac)
      2'd1:    c = '{-8'sd1, 8'sd4, -8'sd10, 8'sd58, 8'sd17, -8'sd5, 8'sd1, 8'sd0};
      2'd2:    c = '{-8'sd1, 8'sd4, -8'sd11, 8'sd40, 8'sd40, -8'sd11, 8'sd4, -8'sd1};
      2'd3:    c = '{8'sd0, 8'sd1, -8'sd5, 8'sd17, 8'sd58, -8'sd10, 8'sd4, -8'sd1};
      default: c = '{8'sd0, 8'sd0, 8'sd0, 8'sd64, 8'sd0, 8'sd0, 8'sd0, 8'sd0};
    endcase
    return c[t];
  endfunction

  function automatic logic signed [7:0] chroma_tap(input logic [2:0] frac, input logic [1:0] t);
    logic signed [7:0] c [4];
    case (frac)
      3'd1:    c = '{-8'sd2, 8'sd58, 8'sd10, -8'sd2};
      3'd2:    c = '{-8'sd4, 8'sd54, 8'sd16, -8'sd2};
      3'd3:    c = '{-8'sd6, 8'sd46, 8'sd28, -8'sd4};
      3'd4:    c = '{-8'sd4, 8'sd36, 8'sd36, -8'sd4};
      3'd5:    c = '{-8'sd4, 8'sd28, 8'sd46, -8'sd6};
      3'd6:    c = '{-8'sd2, 8'sd16, 8'sd54, -8'sd4};
      3'd7:    c = '{-8'sd2, 8'sd10, 8'sd58, -8'sd2};
      default: c = '{8'sd0, 8'sd64, 8'sd0, 8'sd0};
    endcase
    return c[t];
  endfunction

  function automatic logic [X_W-1:0] clamp_x(input logic signed [POS_W-1:0] x, input logic [X_W-1:0] limit);
    if (x < 0) begin
      return '0;
    end
    if (x > $signed(POS_W'(limit)) - 1) begin
      return limit - 1'b1;
    end
    return X_W'(x);
  endfunction

  function automatic logic [Y_W-1:0] clamp_y(input logic signed [POS_W-1:0] y, input logic [Y_W-1:0] limit);
    if (y < 0) begin
      return '0;
    end
    if (y > $signed(POS_W'(limit)) - 1) begin
      return limit - 1'b1;
    end
    return Y_W'(y);
  endfunction

  // data RAM word of a row of a line; a plane's line index is {ty[0], tx[0], way} and tx[0] is the bank
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_ADDR_W-1:0] bank_word(input logic [PLINE_W-1:0] line, input logic [2:0] row);
    return {line[PLINE_W-1], line[WAY_W-1:0], row};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // a record for the read-out: a framing record, or a PU header whose samples follow
  typedef struct packed {
    logic                 is_pu;
    logic [PU_SLOT_W-1:0] pu_slot;
    logic [4:0]           pu_base;
    ipred_rec_t           rec;
  } out_job_t;

endpackage
