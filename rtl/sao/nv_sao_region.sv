module nv_sao_region
  import nv_pkg::*;
  import nv_dbf_pkg::*;
  import nv_sao_pkg::*;
#(
  parameter int unsigned MAX_PIC_WIDTH  = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176
) (
  input  logic          i_clk,
  input  logic          i_rst_n,
  // dbk stream head
  input  logic          i_dbk_valid,
  output logic          o_dbk_pop,
  input  dbk_rec_t      i_dbk,
  // picture parameters, complete after the last K_PIC beat
  output logic          o_pic_valid,
  output pic_param_t    o_pic,
  // SAO output to the picture writer
  output logic          o_out_valid,
  input  logic          i_out_ready,
  output out_beat_t     o_out
);

  localparam int unsigned ROW_WORDS     = MAX_PIC_WIDTH / 8;
  localparam int unsigned ROW_AW        = $clog2(ROW_WORDS);
  localparam int unsigned COL_LUMA_AW   = $clog2(MAX_PIC_HEIGHT);
  localparam int unsigned COL_CHROMA_AW = $clog2(MAX_PIC_HEIGHT / 2);
  localparam int unsigned ABOVE_DEPTH   = MAX_PIC_WIDTH / 16;
  localparam int unsigned COLUMN_DEPTH  = MAX_PIC_HEIGHT / 16;
  localparam int unsigned ABOVE_AW      = $clog2(ABOVE_DEPTH);
  localparam int unsigned COLUMN_AW     = $clog2(COLUMN_DEPTH);
  localparam int unsigned WORDS         = LANES / 8;

  typedef enum logic [3:0] {
    R_IDLE,
    R_CTB,
    R_MASK,
    R_FETCH,
    R_ROWS,
    R_FLUSH,
    R_STORE,
    R_END,
    R_PIC_END
  } state_e;

  state_e state_r;

  // the whole picture record is kept; the region reads some of its fields
  /* verilator lint_off UNUSEDSIGNAL */
  pic_param_t pic_r;
  ctu_info_t  info_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       pic_valid_r;

  // region geometry of the current plane, in plane samples
  logic            chroma_r;
  logic [6:0]      size_r;
  logic [X_W-1:0]  x0_r;
  logic [Y_W-1:0]  y0_r;
  logic            first_col_r;
  logic            first_row_r;
  logic            last_col_r;
  logic            last_row_r;
  logic            tile_right_r;
  logic [X_W-1:0]  plane_width;
  logic [Y_W-1:0]  plane_height;
  logic [X_W-1:0]  plane_x0;
  logic [Y_W-1:0]  plane_y0;
  logic [6:0]      plane_size;
  logic [X_W-1:0]  region_x_start;
  logic [X_W-1:0]  region_x_end;
  logic [Y_W-1:0]  region_y_start;
  logic [Y_W-1:0]  region_y_end;
  logic [X_W-1:0]  window_x;
  logic [X_W-1:0]  out_x_start;
  logic [X_W-1:0]  out_x_end;
  logic [Y_W-1:0]  out_y_start;
  logic [2:0]      border;

  // luma areas are shifted by 4, chroma areas by 2; the window adds the column buffer's border
  assign border       = chroma_r ? 3'd2 : 3'd4;
  assign plane_width  = chroma_r ? pic_r.width >> 1 : pic_r.width;
  assign plane_height = chroma_r ? pic_r.height >> 1 : pic_r.height;
  assign plane_x0     = chroma_r ? x0_r >> 1 : x0_r;
  assign plane_y0     = chroma_r ? y0_r >> 1 : y0_r;
  assign plane_size   = chroma_r ? size_r >> 1 : size_r;

  assign region_x_start = first_col_r ? '0 : plane_x0 - X_W'(border);
  assign region_x_end   = last_col_r ? plane_width : plane_x0 + X_W'(plane_size) - X_W'(border);
  assign region_y_start = first_row_r ? '0 : plane_y0 - Y_W'(border);
  assign region_y_end   = last_row_r ? plane_height : plane_y0 + Y_W'(plane_size) - Y_W'(border);
  assign window_x       = first_col_r ? '0 : region_x_start - X_W'(border);
  assign out_x_start    = first_col_r ? '0 : region_x_start - 1'b1;
  assign out_x_end      = last_col_r ? plane_width : region_x_end - 1'b1;
  assign out_y_start    = first_row_r ? '0 : region_y_start - 1'b1;

  // the next CTB column starts another tile
  logic tile_right;

  always_comb begin
    tile_right = 1'b0;
    for (int column = 1; column < MAX_TILE_COLS; column++) begin
      if (5'(column) < pic_r.num_tile_cols
          && pic_r.tile_col_start[CTB_X_W * column +: CTB_X_W] == info_r.ctb_x + 1'b1) begin
        tile_right = pic_r.tiles_enabled;
      end
    end
  end

  // lanes: luma sample i of the window, or chroma pair i/2 component i%2
  function automatic logic [6:0] lane_of(input logic [X_W-1:0] x, input logic [X_W-1:0] origin, input logic chroma);
    return chroma ? 7'((x - origin) << 1) : 7'(x - origin);
  endfunction

  // CTB information: current, left, above and above-left

  ctb_sao_t    cur_r;
  ctb_sao_t    above_r;
  left_entry_t left_r;

  logic                above_rd_en;
  ctb_sao_t            above_rd_data;
  logic                above_wr_en;
  logic                column_rd_en;
  left_entry_t         column_rd_data;
  logic                column_wr_en;

  nv_ram_1r1w #(
    .WIDTH($bits(ctb_sao_t)),
    .DEPTH(ABOVE_DEPTH)
  ) u_above (
    .i_clk(i_clk),
    .i_rd_en(above_rd_en),
    .i_rd_addr(ABOVE_AW'(info_r.ctb_x)),
    .o_rd_data(above_rd_data),
    .i_wr_en(above_wr_en),
    .i_wr_addr(ABOVE_AW'(info_r.ctb_x)),
    .i_wr_data(cur_r)
  );

  nv_ram_1r1w #(
    .WIDTH($bits(left_entry_t)),
    .DEPTH(COLUMN_DEPTH)
  ) u_column (
    .i_clk(i_clk),
    .i_rd_en(column_rd_en),
    .i_rd_addr(COLUMN_AW'(info_r.ctb_y)),
    .o_rd_data(column_rd_data),
    .i_wr_en(column_wr_en),
    .i_wr_addr(COLUMN_AW'(info_r.ctb_y)),
    .i_wr_data({cur_r, above_r})
  );

  // row and column buffers of deblocked samples

  logic                     row_rd_en;
  logic [ROW_AW-1:0]        row_rd_addr;
  logic [1:0][SAMPLES_W-1:0] row_rd_data;
  logic                     row_wr_en;
  logic [ROW_AW-1:0]        row_wr_addr;
  logic [1:0][SAMPLES_W-1:0] row_wr_data;
  logic                     col_rd_en;
  logic [COL_LUMA_AW-1:0]   col_rd_addr;
  logic [4*SAMPLE_W-1:0]    col_luma_rd_data;
  logic [4*SAMPLE_W-1:0]    col_chroma_rd_data;
  logic                     col_wr_en;
  logic [COL_LUMA_AW-1:0]   col_wr_addr;
  logic [4*SAMPLE_W-1:0]    col_wr_data;

  for (genvar plane = 0; plane < 2; plane++) begin : g_rows
    for (genvar row = 0; row < 2; row++) begin : g_row
      logic [SAMPLES_W-1:0] data;
      nv_ram_1r1w #(
        .WIDTH(SAMPLES_W),
        .DEPTH(ROW_WORDS)
      ) u_row (
        .i_clk(i_clk),
        .i_rd_en(row_rd_en && chroma_r == 1'(plane)),
        .i_rd_addr(row_rd_addr),
        .o_rd_data(data),
        .i_wr_en(row_wr_en && chroma_r == 1'(plane)),
        .i_wr_addr(row_wr_addr),
        .i_wr_data(row_wr_data[row])
      );
    end
  end

  assign row_rd_data = chroma_r ? {g_rows[1].g_row[1].data, g_rows[1].g_row[0].data}
                                : {g_rows[0].g_row[1].data, g_rows[0].g_row[0].data};

  // the next CTB of the row lies in another tile and comes after this tile's later CTB rows, so a CTB at
  // a tile's right edge keeps its last window word of the rows above here, by CTB column
  logic                      edge_rd_en;
  logic [1:0][SAMPLES_W-1:0] edge_rd_data;
  logic                      edge_wr_en;

  for (genvar plane = 0; plane < 2; plane++) begin : g_edges
    for (genvar row = 0; row < 2; row++) begin : g_edge
      logic [SAMPLES_W-1:0] data;
      nv_ram_1r1w #(
        .WIDTH(SAMPLES_W),
        .DEPTH(ABOVE_DEPTH)
      ) u_edge (
        .i_clk(i_clk),
        .i_rd_en(edge_rd_en && chroma_r == 1'(plane)),
        .i_rd_addr(ABOVE_AW'(info_r.ctb_x)),
        .o_rd_data(data),
        .i_wr_en(edge_wr_en && chroma_r == 1'(plane)),
        .i_wr_addr(ABOVE_AW'(info_r.ctb_x)),
        .i_wr_data(row_wr_data[row])
      );
    end
  end

  assign edge_rd_data = chroma_r ? {g_edges[1].g_edge[1].data, g_edges[1].g_edge[0].data}
                                 : {g_edges[0].g_edge[1].data, g_edges[0].g_edge[0].data};

  nv_ram_1r1w #(
    .WIDTH(4 * SAMPLE_W),
    .DEPTH(MAX_PIC_HEIGHT)
  ) u_col_luma (
    .i_clk(i_clk),
    .i_rd_en(col_rd_en && !chroma_r),
    .i_rd_addr(col_rd_addr),
    .o_rd_data(col_luma_rd_data),
    .i_wr_en(col_wr_en && !chroma_r),
    .i_wr_addr(col_wr_addr),
    .i_wr_data(col_wr_data)
  );

  nv_ram_1r1w #(
    .WIDTH(4 * SAMPLE_W),
    .DEPTH(MAX_PIC_HEIGHT / 2)
  ) u_col_chroma (
    .i_clk(i_clk),
    .i_rd_en(col_rd_en && chroma_r),
    .i_rd_addr(COL_CHROMA_AW'(col_rd_addr)),
    .o_rd_data(col_chroma_rd_data),
    .i_wr_en(col_wr_en && chroma_r),
    .i_wr_addr(COL_CHROMA_AW'(col_wr_addr)),
    .i_wr_data(col_wr_data)
  );

  // window: rows y-1, y and y+1 around the output row, and the row being received

  sample_t [LANES-1:0] above_row_r;
  sample_t [LANES-1:0] middle_row_r;
  sample_t [LANES-1:0] below_row_r;
  sample_t [LANES-1:0] incoming_r;
  logic [Y_W-1:0]      incoming_y_r;
  logic                incoming_done_r;
  logic [Y_W:0]        below_y_r;
  logic                col_data_pending_r;
  logic [3:0]          fetch_step_r;
  logic [3:0][SAMPLE_W-1:0] col_next_r;
  logic [3:0]          store_step_r;

  // output row engine
  logic                compute_busy_r;
  logic                compute_header_r;
  logic [Y_W-1:0]      compute_y_r;
  logic [6:0]          compute_lane_r;
  logic [6:0]          compute_lane_end_r;

  dbk_samples_t beat;
  logic         beat_in;
  logic         row_complete;
  logic         shift_window;
  logic         compute_start;
  logic         flush_start;
  logic         flush_done;

  // views of the record payload; each reads the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  param_beat_t  param_beat;
  dbk_ctb_t     ctb_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  dbk_mask_t    mask_beat;

  assign beat       = dbk_samples_t'(i_dbk.payload[$bits(dbk_samples_t)-1:0]);
  assign param_beat = param_beat_t'(i_dbk.payload[BEAT_W-1:0]);
  assign ctb_beat   = dbk_ctb_t'(i_dbk.payload[$bits(dbk_ctb_t)-1:0]);
  assign mask_beat  = dbk_mask_t'(i_dbk.payload[$bits(dbk_mask_t)-1:0]);

  // a received row is complete with the beat that reaches the region's right end
  assign beat_in      = state_r == R_ROWS && i_dbk_valid && i_dbk.kind == K_DATA
                        && i_dbk.beat_kind == 2'(DBK_SAMPLES) && beat.chroma == chroma_r && !incoming_done_r;
  assign row_complete = beat_in && (X_W'(beat.x) + X_W'(chroma_r ? {1'b0, beat.count[3:1]} : beat.count) >= region_x_end);

  // the window shifts once the engine has finished the previous output row
  assign shift_window = incoming_done_r && !compute_busy_r && !col_data_pending_r;
  assign compute_start = shift_window && incoming_y_r >= out_y_start + 1'b1;
  assign flush_start  = state_r == R_FLUSH && !compute_busy_r;
  assign flush_done   = state_r == R_FLUSH && !compute_busy_r && !(last_row_r && below_y_r != (Y_W + 1)'(region_y_end) + 1'b1);

  // SAO lanes

  // the lanes are cut in three stages: operands, then the class and offset, then the add and the clip
  typedef logic signed [12:0] offset_t;

  sample_t [7:0]       lane_center;
  sample_t [7:0][1:0]  lane_neighbour;
  sao_comp_t [7:0]     lane_comp;
  logic [7:0]          lane_usable;
  logic [7:0]          lane_keep;
  sample_t [7:0]       class_center;
  offset_t [7:0]       class_offset;
  logic            out_push;
  out_beat_t       out_beat;
  logic            out_ready;
  logic [4:0]      out_count;

  // class offsets of each edge-offset class: the two neighbours as (dx, dy)
  function automatic logic signed [1:0] class_dx(input logic [1:0] eo_class, input logic second);
    case (eo_class)
      2'd0: return second ? 2'sd1 : -2'sd1;
      2'd1: return 2'sd0;
      2'd2: return second ? 2'sd1 : -2'sd1;
      default: return second ? -2'sd1 : 2'sd1;
    endcase
  endfunction

  function automatic logic signed [1:0] class_dy(input logic [1:0] eo_class, input logic second);
    case (eo_class)
      2'd0: return 2'sd0;
      default: return second ? 2'sd1 : -2'sd1;
    endcase
  endfunction

  // CTB of a position in the window's four CTBs: bit 0 left of x0, bit 1 above y0
  function automatic logic [1:0] ctb_select(input logic [X_W:0] x, input logic [Y_W:0] y,
                                            input logic [X_W-1:0] origin_x, input logic [Y_W-1:0] origin_y);
    return {y < {1'b0, origin_y}, x < {1'b0, origin_x}};
  endfunction

  ctb_sao_t [3:0] ctbs;

  assign ctbs[0] = cur_r;
  assign ctbs[1] = left_r.ctb;
  assign ctbs[2] = above_r;
  assign ctbs[3] = left_r.above;

  // lane stage 1: the component, the samples and whether each neighbour may be used
  always_comb begin
    logic [6:0]         index;
    logic [X_W:0]       x;
    logic [Y_W:0]       y;
    ctb_sao_t           own_ctb;
    sao_comp_t          comp;
    logic [2:0]         keep_row;
    logic [2:0]         keep_col;
    logic               usable;
    logic signed [1:0]  dx;
    logic signed [1:0]  dy;
    logic [X_W+1:0]     nx;
    logic [Y_W+1:0]     ny;
    logic [6:0]         neighbour_index;
    sample_t            neighbour;
    // only the slice and tile identity of a neighbour's CTB is read
    /* verilator lint_off UNUSEDSIGNAL */
    ctb_sao_t           other;
    /* verilator lint_on UNUSEDSIGNAL */
    lane_center    = '0;
    lane_neighbour = '0;
    lane_comp      = '0;
    lane_usable    = '0;
    lane_keep      = '0;
    for (int lane = 0; lane < 8; lane++) begin
      index     = compute_lane_r + 7'(lane);
      x         = (X_W + 1)'(window_x) + (X_W + 1)'(chroma_r ? {1'b0, index[6:1]} : index);
      y         = (Y_W + 1)'(compute_y_r);
      own_ctb   = ctbs[ctb_select(x, y, plane_x0, plane_y0)];
      comp      = !chroma_r ? own_ctb.sao.luma : (index[0] ? own_ctb.sao.cr : own_ctb.sao.cb);
      keep_row  = 3'(((chroma_r ? y << 1 : y) & (Y_W + 1)'(size_r - 7'd1)) >> 3);
      keep_col  = 3'(((chroma_r ? x << 1 : x) & (X_W + 1)'(size_r - 7'd1)) >> 3);
      usable    = 1'b1;
      for (int side = 0; side < 2; side++) begin
        dx = class_dx(comp.eo_class, 1'(side));
        dy = class_dy(comp.eo_class, 1'(side));
        nx = (X_W + 2)'(x) + (X_W + 2)'(signed'(dx));
        ny = (Y_W + 2)'(y) + (Y_W + 2)'(signed'(dy));
        neighbour_index = index + 7'(chroma_r ? signed'(dx) * 2 : signed'(dx));
        neighbour = dy < 0 ? above_row_r[neighbour_index]
                  : (dy > 0 ? below_row_r[neighbour_index] : middle_row_r[neighbour_index]);
        other = ctbs[ctb_select(nx[X_W:0], ny[Y_W:0], plane_x0, plane_y0)];
        // outside the picture, or across a slice or tile boundary that loop filters may not cross
        if (nx[X_W+1] || ny[Y_W+1] || nx >= (X_W + 2)'(plane_width) || ny >= (Y_W + 2)'(plane_height)) begin
          usable = 1'b0;
        end else if (other.slice_addr_rs != own_ctb.slice_addr_rs
                     && ((other.addr_ts < own_ctb.addr_ts && !own_ctb.lf_across_slices)
                         || (own_ctb.addr_ts < other.addr_ts && !other.lf_across_slices))) begin
          usable = 1'b0;
        end else if (other.tile_idx != own_ctb.tile_idx && !pic_r.loop_filter_across_tiles) begin
          usable = 1'b0;
        end
        lane_neighbour[lane][side] = neighbour;
      end
      lane_center[lane] = middle_row_r[index];
      lane_comp[lane]   = comp;
      lane_usable[lane] = usable;
      lane_keep[lane]   = own_ctb.keep[{keep_row, keep_col}];
    end
  end

  // lane stage 1 registers
  logic                s1_valid_r;
  out_beat_t           s1_beat_r;
  sample_t [7:0]       s1_center_r;
  sample_t [7:0][1:0]  s1_neighbour_r;
  sao_comp_t [7:0]     s1_comp_r;
  logic [7:0]          s1_usable_r;
  logic [7:0]          s1_keep_r;
  logic [3:0]          s1_bit_depth_r;

  // lane stage 2: the band or edge class and its offset; SaoOffsetVal takes no shift up to 10 bits
  always_comb begin
    // the edge class was used in stage 1
    /* verilator lint_off UNUSEDSIGNAL */
    sao_comp_t          comp;
    /* verilator lint_on UNUSEDSIGNAL */
    sample_t            center;
    sample_t            neighbour;
    logic signed [12:0] offset;
    logic [4:0]         band;
    logic signed [2:0]  edge_sum;
    class_center = s1_center_r;
    class_offset = '0;
    for (int lane = 0; lane < 8; lane++) begin
      comp     = s1_comp_r[lane];
      center   = s1_center_r[lane];
      offset   = '0;
      band     = 5'(center >> (s1_bit_depth_r - 4'd5));
      band     = band - comp.band_position;
      edge_sum = '0;
      for (int side = 0; side < 2; side++) begin
        neighbour = s1_neighbour_r[lane][side];
        edge_sum  = edge_sum + (center > neighbour ? 3'sd1 : (center < neighbour ? -3'sd1 : 3'sd0));
      end
      if (comp.type_idx == 2'd1) begin
        case (band)
          5'd0: offset = 13'(comp.offset_0);
          5'd1: offset = 13'(comp.offset_1);
          5'd2: offset = 13'(comp.offset_2);
          5'd3: offset = 13'(comp.offset_3);
          default: offset = '0;
        endcase
      end else if (comp.type_idx == 2'd2 && s1_usable_r[lane]) begin
        case (edge_sum)
          -3'sd2: offset = 13'(comp.offset_0);
          -3'sd1: offset = 13'(comp.offset_1);
          3'sd1:  offset = 13'(comp.offset_2);
          3'sd2:  offset = 13'(comp.offset_3);
          default: offset = '0;
        endcase
      end
      if (s1_keep_r[lane]) begin
        offset = '0;
      end
      class_offset[lane] = offset;
    end
  end

  always_comb begin
    out_push = 1'b0;
    out_beat = '0;
    out_beat.chroma = chroma_r;
    if (compute_busy_r && compute_header_r) begin
      out_push       = 1'b1;
      out_beat.kind  = OUT_ROW;
      out_beat.y     = (Y_W + 1)'(compute_y_r);
      out_beat.x     = window_x + X_W'(chroma_r ? {1'b0, compute_lane_r[6:1]} : compute_lane_r);
      out_beat.count = 8'(compute_lane_end_r - compute_lane_r);
      out_beat.hold  = !last_col_r && !tile_right_r;
    end else if (compute_busy_r) begin
      out_push       = 1'b1;
      out_beat.kind  = OUT_SAMPLES;
      out_beat.y     = (Y_W + 1)'(compute_y_r);
      out_beat.x     = window_x + X_W'(chroma_r ? {1'b0, compute_lane_r[6:1]} : compute_lane_r);
      out_beat.count = compute_lane_end_r - compute_lane_r > 7'd8 ? 8'd8 : 8'(compute_lane_end_r - compute_lane_r);
    end else if (state_r == R_END && last_col_r && i_dbk_valid && i_dbk.kind == K_CTU_END) begin
      // the CTB row's rows above the next row's areas are written once the last CTB of the row is
      out_push      = 1'b1;
      out_beat.kind = OUT_MARK;
      out_beat.y    = last_row_r ? (Y_W + 1)'(pic_r.height) : (Y_W + 1)'(y0_r) + (Y_W + 1)'(size_r) - (Y_W + 1)'(6);
    end else if (state_r == R_PIC_END) begin
      out_push      = 1'b1;
      out_beat.kind = OUT_PIC_END;
    end
  end

  logic engine_step;

  assign engine_step = out_push && out_ready && compute_busy_r;

  // lane stage 3: each beat waits two cycles for its samples; the engine keeps a FIFO entry free for each
  localparam int unsigned OUT_DEPTH = 16;

  logic          s2_valid_r;
  out_beat_t     s2_beat_r;
  sample_t [7:0] s2_center_r;
  offset_t [7:0] s2_offset_r;
  logic [3:0]    s2_bit_depth_r;
  out_beat_t     s2_beat;

  assign out_ready = 32'(out_count) + 32'(s1_valid_r) + 32'(s2_valid_r) < OUT_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= out_push && out_ready;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_beat_r      <= out_beat;
    s1_center_r    <= lane_center;
    s1_neighbour_r <= lane_neighbour;
    s1_comp_r      <= lane_comp;
    s1_usable_r    <= lane_usable;
    s1_keep_r      <= lane_keep;
    s1_bit_depth_r <= chroma_r ? pic_r.bit_depth_chroma : pic_r.bit_depth_luma;
    s2_beat_r      <= s1_beat_r;
    s2_center_r    <= class_center;
    s2_offset_r    <= class_offset;
    s2_bit_depth_r <= s1_bit_depth_r;
  end

  always_comb begin
    offset_t value;
    offset_t top;
    s2_beat = s2_beat_r;
    top     = offset_t'((13'd1 << s2_bit_depth_r) - 13'd1);
    for (int lane = 0; lane < 8; lane++) begin
      value = offset_t'(s2_center_r[lane]) + s2_offset_r[lane];
      if (value < 0) begin
        s2_beat.sample[lane] = '0;
      end else if (value > top) begin
        s2_beat.sample[lane] = sample_t'(top);
      end else begin
        s2_beat.sample[lane] = value[SAMPLE_W-1:0];
      end
    end
    if (s2_beat_r.kind != OUT_SAMPLES) begin
      s2_beat.sample = '0;
    end
  end

  nv_fifo #(
    .WIDTH($bits(out_beat_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(s2_valid_r),
    .o_push_ready(),
    .i_push_data(s2_beat),
    .o_pop_valid(o_out_valid),
    .i_pop_ready(i_out_ready),
    .o_pop_data(o_out),
    .o_count(out_count)
  );

  // control

  always_comb begin
    o_dbk_pop = 1'b0;
    case (state_r)
      R_IDLE:  o_dbk_pop = i_dbk_valid && i_dbk.kind != K_PIC_END;
      R_CTB:   o_dbk_pop = i_dbk_valid;
      R_MASK:  o_dbk_pop = i_dbk_valid;
      R_ROWS:  o_dbk_pop = beat_in;
      R_END:   o_dbk_pop = i_dbk_valid && i_dbk.kind == K_CTU_END && (!last_col_r || out_ready);
      R_PIC_END: o_dbk_pop = out_ready;
      default: o_dbk_pop = 1'b0;
    endcase
  end

  logic [6:0] fetch_words;
  logic [6:0] store_words;

  // the next CTB of the row still reads the rows above from the words its window overlaps, so this CTB
  // stores only the words left of that window; the next CTB stores the rest from its own window
  assign fetch_words = 7'((lane_of(region_x_end, window_x, chroma_r) + 7'd7) >> 3);
  assign store_words = last_col_r ? fetch_words
                     : 7'(lane_of(plane_x0 + X_W'(plane_size) - X_W'({border, 1'b0}), window_x, chroma_r) >> 3);

  always_comb begin
    above_rd_en  = state_r == R_FETCH && fetch_step_r == '0 && !chroma_r;
    column_rd_en = state_r == R_FETCH && fetch_step_r == '0 && !chroma_r;
    row_rd_en    = state_r == R_FETCH && !first_row_r && 7'(fetch_step_r) < fetch_words;
    row_rd_addr  = ROW_AW'((window_x << (chroma_r ? 1 : 0)) >> 3) + ROW_AW'(fetch_step_r);
    // the column buffer word of the next row is read as the previous row completes
    col_rd_en    = !first_col_r && ((state_r == R_FETCH && fetch_step_r == '0)
                                  || (row_complete && Y_W'(incoming_y_r + 1'b1) < region_y_end));
    col_rd_addr  = COL_LUMA_AW'(state_r == R_FETCH ? region_y_start : incoming_y_r + 1'b1);
    col_wr_en    = !last_col_r && row_complete;
    col_wr_addr  = COL_LUMA_AW'(incoming_y_r);
    row_wr_en    = state_r == R_STORE && !last_row_r && 7'(store_step_r) < store_words;
    row_wr_addr  = ROW_AW'((window_x << (chroma_r ? 1 : 0)) >> 3) + ROW_AW'(store_step_r);
    row_wr_data  = {below_row_r[8 * store_step_r +: 8], middle_row_r[8 * store_step_r +: 8]};
    edge_rd_en   = state_r == R_FETCH && !first_row_r && tile_right_r && 7'(fetch_step_r) + 7'd1 == fetch_words;
    edge_wr_en   = state_r == R_STORE && !last_row_r && tile_right_r && 7'(store_step_r) + 7'd1 == fetch_words;
    above_wr_en  = state_r == R_END && i_dbk_valid && i_dbk.kind == K_CTU_END;
    column_wr_en = above_wr_en;
  end

  // the last 4 window lanes of the completed row, with the beat's samples merged in
  sample_t [LANES-1:0] incoming_merged;

  always_comb begin
    incoming_merged = incoming_r;
    for (int k = 0; k < 8; k++) begin
      logic [6:0] position;
      position = lane_of(beat.x, window_x, chroma_r) + 7'(k);
      if (beat_in && 4'(k) < beat.count && position < 7'(LANES)) begin
        incoming_merged[position] = beat.sample[k];
      end
    end
    col_wr_data = '0;
    for (int k = 0; k < 4; k++) begin
      col_wr_data[SAMPLE_W * k +: SAMPLE_W] = incoming_merged[lane_of(region_x_end, window_x, chroma_r) - 7'd4 + 7'(k)];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r            <= R_IDLE;
      pic_valid_r        <= 1'b0;
      chroma_r           <= 1'b0;
      incoming_done_r    <= 1'b0;
      col_data_pending_r <= 1'b0;
      compute_busy_r     <= 1'b0;
      compute_header_r   <= 1'b0;
      fetch_step_r       <= '0;
      store_step_r       <= '0;
    end else begin
      col_data_pending_r <= col_rd_en && state_r == R_ROWS;
      case (state_r)
        R_IDLE: begin
          if (i_dbk_valid) begin
            case (i_dbk.kind)
              K_PIC: begin
                pic_valid_r <= param_beat.index == PARAM_IDX_W'(PIC_PARAM_BEATS - 1);
              end
              K_CTU: begin
                state_r <= R_CTB;
              end
              K_PIC_END: begin
                state_r     <= R_PIC_END;
                pic_valid_r <= 1'b0;
              end
              default: begin
              end
            endcase
          end
        end
        R_CTB:  if (i_dbk_valid) state_r <= R_MASK;
        R_MASK: begin
          if (i_dbk_valid) begin
            state_r      <= R_FETCH;
            chroma_r     <= 1'b0;
            fetch_step_r <= '0;
          end
        end
        R_FETCH: begin
          fetch_step_r <= fetch_step_r + 4'd1;
          if (fetch_step_r == 4'(WORDS)) begin
            state_r         <= R_ROWS;
            incoming_done_r <= 1'b0;
          end
        end
        R_ROWS: begin
          if (row_complete) begin
            incoming_done_r <= 1'b1;
          end else if (shift_window) begin
            incoming_done_r <= 1'b0;
            if (incoming_y_r + 1'b1 == region_y_end) begin
              state_r <= R_FLUSH;
            end
          end
        end
        R_FLUSH: begin
          if (flush_done) begin
            state_r      <= R_STORE;
            store_step_r <= '0;
          end
        end
        R_STORE: begin
          store_step_r <= store_step_r + 4'd1;
          if (store_step_r == 4'(WORDS)) begin
            if (!chroma_r) begin
              chroma_r     <= 1'b1;
              state_r      <= R_FETCH;
              fetch_step_r <= '0;
            end else begin
              state_r <= R_END;
            end
          end
        end
        R_END: begin
          if (o_dbk_pop) begin
            state_r  <= R_IDLE;
            chroma_r <= 1'b0;
          end
        end
        R_PIC_END: begin
          if (out_ready) begin
            state_r <= R_IDLE;
          end
        end
        default: state_r <= R_IDLE;
      endcase

      // the output row engine: a header, then 8 lanes a cycle
      if (compute_start || flush_start && last_row_r && below_y_r == (Y_W + 1)'(region_y_end)) begin
        compute_busy_r     <= 1'b1;
        compute_header_r   <= 1'b1;
      end else if (engine_step) begin
        compute_header_r <= 1'b0;
        if (!compute_header_r && compute_lane_r + 7'd8 >= compute_lane_end_r) begin
          compute_busy_r <= 1'b0;
        end
      end
    end
  end

  // picture shadow
  logic pic_wr;

  assign pic_wr = o_dbk_pop && state_r == R_IDLE && i_dbk.kind == K_PIC;

  nv_param_shadow #(
    .RECORD_W($bits(pic_param_t))
  ) u_pic (
    .i_clk(i_clk),
    .i_wr(pic_wr),
    .i_index(param_beat.index),
    .i_word(param_beat.word),
    .o_record(pic_r)
  );

  // datapath registers
  always_ff @(posedge i_clk) begin
    if (o_dbk_pop && state_r == R_IDLE && i_dbk.kind == K_CTU) begin
      info_r <= ctu_info_t'(i_dbk.payload[CTU_INFO_W-1:0]);
    end

    // info_r and pic_r hold for the whole CTB and nothing reads the geometry before R_FETCH, so it is
    // registered in R_CTB to keep the shift by log2_ctb and the compares off the lane path
    if (state_r == R_CTB) begin
      size_r      <= 7'd1 << pic_r.log2_ctb;
      x0_r        <= X_W'(info_r.ctb_x) << pic_r.log2_ctb;
      y0_r        <= Y_W'(info_r.ctb_y) << pic_r.log2_ctb;
      first_col_r <= info_r.ctb_x == '0;
      first_row_r <= info_r.ctb_y == '0;
      last_col_r  <= info_r.ctb_x == pic_r.width_ctbs - 1'b1;
      last_row_r  <= info_r.ctb_y == pic_r.height_ctbs - 1'b1;
    end
    if (o_dbk_pop && state_r == R_CTB) begin
      tile_right_r           <= tile_right;
      cur_r.sao              <= ctb_beat.sao;
      cur_r.slice_addr_rs    <= ctb_beat.slice_addr_rs;
      cur_r.addr_ts          <= info_r.addr_ts;
      cur_r.lf_across_slices <= ctb_beat.lf_across_slices;
      cur_r.tile_idx         <= ctb_beat.tile_idx;
    end
    if (o_dbk_pop && state_r == R_MASK) begin
      cur_r.keep <= mask_beat.keep;
    end
    if (state_r == R_FETCH && fetch_step_r == 4'd1 && !chroma_r) begin
      above_r <= above_rd_data;
      left_r  <= column_rd_data;
    end

    // rows above the area from the row buffers
    if (state_r == R_FETCH && fetch_step_r == '0) begin
      incoming_y_r <= region_y_start;
      below_y_r    <= (Y_W + 1)'(region_y_start);
    end
    if (state_r == R_FETCH && fetch_step_r != '0 && !first_row_r) begin
      if (tile_right_r && 7'(fetch_step_r) == fetch_words) begin
        middle_row_r[8 * (fetch_step_r - 4'd1) +: 8] <= edge_rd_data[0];
        below_row_r[8 * (fetch_step_r - 4'd1) +: 8]  <= edge_rd_data[1];
      end else begin
        middle_row_r[8 * (fetch_step_r - 4'd1) +: 8] <= row_rd_data[0];
        below_row_r[8 * (fetch_step_r - 4'd1) +: 8]  <= row_rd_data[1];
      end
    end

    // the received row, with its column-buffer border
    if (beat_in) begin
      incoming_r <= incoming_merged;
    end
    // the column-buffer border of the next row waits beside the received row until the window shifts
    if (col_data_pending_r || (state_r == R_FETCH && fetch_step_r == 4'd1)) begin
      col_next_r <= chroma_r ? col_chroma_rd_data : col_luma_rd_data;
    end
    if (state_r == R_FETCH && fetch_step_r == 4'(WORDS)) begin
      incoming_r[3:0] <= col_next_r;
    end
    if (shift_window) begin
      incoming_r[3:0] <= col_next_r;
      above_row_r  <= middle_row_r;
      middle_row_r <= below_row_r;
      below_row_r  <= incoming_r;
      below_y_r    <= (Y_W + 1)'(incoming_y_r) + 1'b1;
      incoming_y_r <= incoming_y_r + 1'b1;
    end
    if (flush_start && last_row_r && below_y_r == (Y_W + 1)'(region_y_end)) begin
      above_row_r  <= middle_row_r;
      middle_row_r <= below_row_r;
      below_y_r    <= below_y_r + 1'b1;
    end

    if (compute_start || (flush_start && last_row_r && below_y_r == (Y_W + 1)'(region_y_end))) begin
      compute_y_r        <= compute_start ? incoming_y_r - 1'b1 : Y_W'(below_y_r - 1'b1);
      compute_lane_r     <= lane_of(out_x_start, window_x, chroma_r);
      compute_lane_end_r <= lane_of(out_x_end, window_x, chroma_r);
    end else if (engine_step && !compute_header_r) begin
      compute_lane_r <= compute_lane_r + 7'd8;
    end
  end

  assign o_pic_valid = pic_valid_r;
  assign o_pic       = pic_r;

`ifndef SYNTHESIS
  property p_window_fits;
    @(posedge i_clk) disable iff (!i_rst_n)
      state_r == R_ROWS |-> lane_of(region_x_end, window_x, chroma_r) <= 7'(LANES);
  endproperty
  assert property (p_window_fits);

  property p_beats_in_order;
    @(posedge i_clk) disable iff (!i_rst_n)
      beat_in |-> (Y_W'(beat.y) == incoming_y_r);
  endproperty
  assert property (p_beats_in_order);

  // a full output FIFO holds the engine where it is
  property p_engine_holds;
    @(posedge i_clk) disable iff (!i_rst_n)
      (compute_busy_r && !out_ready) |=> ($stable(compute_lane_r) && $stable(compute_header_r));
  endproperty
  assert property (p_engine_holds);

  // the CTB geometry is loaded in R_CTB, before any state or the engine reads it
  logic geometry_loaded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      geometry_loaded_r <= 1'b0;
    end else if (state_r == R_CTB) begin
      geometry_loaded_r <= 1'b1;
    end else if (state_r == R_IDLE || state_r == R_PIC_END) begin
      geometry_loaded_r <= 1'b0;
    end
  end

  property p_geometry_loaded;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r inside {R_FETCH, R_ROWS, R_FLUSH, R_STORE, R_END} || compute_busy_r) |-> geometry_loaded_r;
  endproperty
  assert property (p_geometry_loaded);

  property p_rows_after_geometry;
    @(posedge i_clk) disable iff (!i_rst_n)
      beat_in |-> geometry_loaded_r && $past(geometry_loaded_r);
  endproperty
  assert property (p_rows_after_geometry);

  property p_geometry_holds;
    @(posedge i_clk) disable iff (!i_rst_n)
      geometry_loaded_r |-> size_r == 7'd1 << pic_r.log2_ctb
                            && x0_r == X_W'(info_r.ctb_x) << pic_r.log2_ctb
                            && y0_r == Y_W'(info_r.ctb_y) << pic_r.log2_ctb
                            && first_col_r == (info_r.ctb_x == '0)
                            && first_row_r == (info_r.ctb_y == '0)
                            && last_col_r == (info_r.ctb_x == pic_r.width_ctbs - 1'b1)
                            && last_row_r == (info_r.ctb_y == pic_r.height_ctbs - 1'b1);
  endproperty
  assert property (p_geometry_holds);
`endif

endmodule
