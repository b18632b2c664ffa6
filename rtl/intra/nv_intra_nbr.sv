module nv_intra_nbr
  import nv_pkg::*;
  import nv_intra_pkg::*;
#(
  parameter int unsigned SW = 10,
  parameter int unsigned MAX_PIC_WIDTH = 4096
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  // CTU and picture context
  input  logic [CTB_X_W-1:0]   i_ctb_x,
  input  logic [CTB_Y_W-1:0]   i_ctb_y,
  input  logic                 i_avail_left,
  input  logic                 i_avail_up,
  input  logic                 i_avail_up_left,
  input  logic                 i_avail_up_right,
  input  logic [12:0]          i_origin_x,
  input  logic [11:0]          i_origin_y,
  input  logic [6:0]           i_ctb_size,
  input  logic [6:0]           i_rows_in_pic,
  input  logic [6:0]           i_columns_in_pic,
  input  logic [12:0]          i_width,
  input  logic [11:0]          i_height,
  input  logic                 i_constrained,
  input  logic [15:0][15:0]    i_decoded,
  input  logic [15:0][15:0]    i_intra,
  // corner load at a CTU start, copy-out at its end, and the handover that follows
  input  logic                 i_corner_start,
  output logic                 o_corner_done,
  input  logic                 i_copy_start,
  output logic                 o_copy_done,
  input  logic                 i_handover,
  input  logic                 i_pic_end,
  // reference segments, answered in the next cycle
  input  logic                 i_req_valid,
  input  seg_req_t             i_req,
  output logic [3:0][SW-1:0]   o_seg_data,
  output logic [3:0]           o_seg_avail,
  // reads of the CTB buffer being reconstructed
  output logic                 o_buf_rd_en,
  output comp_e                o_buf_rd_plane,
  output logic [5:0]           o_buf_rd_x,
  output logic [5:0]           o_buf_rd_y,
  output logic                 o_buf_rd_column,
  input  logic [7:0][SW-1:0]   i_buf_rd_data
);

  localparam int unsigned LINE_DEPTH = MAX_PIC_WIDTH / 2;
  localparam int unsigned LINE_AW    = $clog2(LINE_DEPTH);
  localparam int unsigned LINE_CB    = MAX_PIC_WIDTH / 4;
  localparam int unsigned LINE_CR    = MAX_PIC_WIDTH / 4 + MAX_PIC_WIDTH / 8;
  localparam int unsigned STORE_W    = 4 * SW + 2;
  localparam int unsigned LEFT_DEPTH = 32;

  typedef logic [SW-1:0] pix_t;

  // four samples and two intra flags, one per pair of samples
  typedef struct packed {
    logic [1:0]  intra;
    pix_t [3:0]  sample;
  } store_word_t;

  typedef enum logic [1:0] {
    COPY_CORNER = 2'd0,
    COPY_LEFT   = 2'd1,
    COPY_LINE   = 2'd2,
    COPY_DONE   = 2'd3
  } copy_phase_e;

  // line word of a plane sample column, x relative to the CTB
  function automatic logic [LINE_AW-1:0] line_index(input comp_e plane, input logic [12:0] luma_origin,
                                                    input logic signed [7:0] x);
    logic [12:0] absolute;
    if (plane == COMP_Y) begin
      absolute = luma_origin + 13'(x);
      return LINE_AW'(absolute >> 2);
    end
    absolute = (luma_origin >> 1) + 13'(x);
    return LINE_AW'(plane == COMP_CB ? LINE_CB : LINE_CR) + LINE_AW'(absolute >> 2);
  endfunction

  function automatic logic [4:0] left_index(input comp_e plane, input logic [3:0] unit_y);
    case (plane)
      COMP_Y:  return {1'b0, unit_y};
      COMP_CB: return 5'd16 + {2'b00, unit_y[2:0]};
      default: return 5'd24 + {2'b00, unit_y[2:0]};
    endcase
  endfunction

  // above line and left column
  logic               line_rd_en;
  logic [LINE_AW-1:0] line_rd_addr;
  store_word_t        line_rd_data;
  logic               line_wr_en;
  logic [LINE_AW-1:0] line_wr_addr;
  store_word_t        line_wr_data;
  logic               left_rd_en;
  logic [4:0]         left_rd_addr;
  store_word_t        left_rd_data;
  logic               left_wr_en;
  logic [4:0]         left_wr_addr;
  store_word_t        left_wr_data;

  nv_ram_1r1w #(
    .WIDTH(STORE_W),
    .DEPTH(LINE_DEPTH)
  ) u_line (
    .i_clk(i_clk),
    .i_rd_en(line_rd_en),
    .i_rd_addr(line_rd_addr),
    .o_rd_data(line_rd_data),
    .i_wr_en(line_wr_en),
    .i_wr_addr(line_wr_addr),
    .i_wr_data(line_wr_data)
  );

  nv_ram_1r1w #(
    .WIDTH(STORE_W),
    .DEPTH(LEFT_DEPTH)
  ) u_left (
    .i_clk(i_clk),
    .i_rd_en(left_rd_en),
    .i_rd_addr(left_rd_addr),
    .o_rd_data(left_rd_data),
    .i_wr_en(left_wr_en),
    .i_wr_addr(left_wr_addr),
    .i_wr_data(left_wr_data)
  );

  // corners of the CTB for each plane, and the ones saved for the CTB to the right
  pix_t [2:0]  corner_r;
  logic [2:0]  corner_intra_r;
  pix_t [2:0]  corner_save_r;
  logic [2:0]  corner_save_intra_r;
  logic        prev_valid_r;
  logic [CTB_X_W-1:0] prev_x_r;
  logic [CTB_Y_W-1:0] prev_y_r;
  logic        corner_active_r;
  logic [1:0]  corner_step_r;
  logic        corner_rd_en;
  logic        corner_rd_valid_r;
  logic [1:0]  corner_rd_plane_r;

  // copy-out state
  copy_phase_e copy_phase_r;
  comp_e       copy_plane_r;
  logic [3:0]  copy_step_r;
  logic        copy_rd_valid_r;
  copy_phase_e copy_rd_phase_r;
  comp_e       copy_rd_plane_r;
  logic [3:0]  copy_rd_step_r;
  logic        copy_issue;
  logic        copy_read_buf;
  logic        copy_read_line;
  logic [5:0]  copy_x;
  logic [5:0]  copy_y;
  logic [3:0]  copy_steps;

  // segment reader state
  ref_src_e    seg_src_r;
  comp_e       seg_plane_r;
  logic [1:0]  seg_lane_r;
  logic [3:0]  seg_unit_avail_r;
  logic [3:0]  seg_unit_avail;
  logic        ref_buf_rd;
  logic        ref_line_rd;
  logic        ref_left_rd;

  // availability of a request from the picture, the CTU flags and the decoded units
  always_comb begin
    logic [7:0] luma_x;
    logic [7:0] luma_y;
    logic [6:0] plane_size;
    logic [12:0] plane_width;
    logic [11:0] plane_height;
    logic [12:0] plane_origin_x;
    logic [11:0] plane_origin_y;
    plane_size     = i_req.plane == COMP_Y ? i_ctb_size : i_ctb_size >> 1;
    plane_width    = i_req.plane == COMP_Y ? i_width : i_width >> 1;
    plane_height   = i_req.plane == COMP_Y ? i_height : i_height >> 1;
    plane_origin_x = i_req.plane == COMP_Y ? i_origin_x : i_origin_x >> 1;
    plane_origin_y = i_req.plane == COMP_Y ? i_origin_y : i_origin_y >> 1;
    luma_x         = '0;
    luma_y         = '0;
    ref_buf_rd     = 1'b0;
    ref_line_rd    = 1'b0;
    ref_left_rd    = 1'b0;
    seg_unit_avail = '0;
    if (i_req_valid) begin
      case (i_req.src)
        SRC_CTB: begin
          for (int i = 0; i < 4; i++) begin
            luma_x = i_req.column ? 8'(i_req.x) : 8'(i_req.x) + 8'(i);
            luma_y = i_req.column ? 8'(i_req.y) + 8'(i) : 8'(i_req.y);
            if (i_req.plane != COMP_Y) begin
              luma_x = luma_x << 1;
              luma_y = luma_y << 1;
            end
            seg_unit_avail[i] = i_decoded[luma_y[5:2]][luma_x[5:2]]
                                && (!i_constrained || i_intra[luma_y[5:2]][luma_x[5:2]]);
          end
          // a segment with nothing decoded is not read, nor one of the block still being written
          ref_buf_rd = seg_unit_avail != '0 && i_req.forwarded == '0;
        end
        SRC_LEFT: begin
          ref_left_rd    = i_avail_left;
          seg_unit_avail = {4{i_avail_left && 12'(plane_origin_y) + 12'(i_req.y[5:0]) < plane_height}};
        end
        SRC_LINE: begin
          ref_line_rd    = (i_req.x < 8'(plane_size) ? i_avail_up : i_avail_up_right)
                           && 13'(plane_origin_x) + 13'(i_req.x) < plane_width;
          seg_unit_avail = {4{ref_line_rd}};
        end
        SRC_CORNER: begin
          seg_unit_avail = {4{i_avail_up_left}};
        end
        default: begin
          seg_unit_avail = '0;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req_valid) begin
      seg_src_r        <= i_req.src;
      seg_plane_r      <= i_req.plane;
      seg_lane_r       <= i_req.lane;
      seg_unit_avail_r <= seg_unit_avail;
    end
  end

  // answer, with the lane of a corner request moved to lane 0
  always_comb begin
    pix_t [3:0] data;
    logic [3:0] flags;
    data  = '0;
    flags = '1;
    case (seg_src_r)
      SRC_CTB: begin
        for (int i = 0; i < 4; i++) begin
          data[i] = i_buf_rd_data[i];
        end
      end
      SRC_LEFT: begin
        data  = left_rd_data.sample;
        flags = {{2{left_rd_data.intra[1]}}, {2{left_rd_data.intra[0]}}};
      end
      SRC_LINE: begin
        data  = line_rd_data.sample;
        flags = {{2{line_rd_data.intra[1]}}, {2{line_rd_data.intra[0]}}};
      end
      SRC_CORNER: begin
        case (seg_plane_r)
          COMP_Y: begin
            data[0]  = corner_r[0];
            flags[0] = corner_intra_r[0];
          end
          COMP_CB: begin
            data[0]  = corner_r[1];
            flags[0] = corner_intra_r[1];
          end
          default: begin
            data[0]  = corner_r[2];
            flags[0] = corner_intra_r[2];
          end
        endcase
      end
      default: begin
        data = '0;
      end
    endcase
    o_seg_data  = data;
    o_seg_avail = seg_unit_avail_r & (i_constrained ? flags : 4'hf);
    if (seg_lane_r != '0) begin
      o_seg_data[0]  = data[seg_lane_r];
      o_seg_avail[0] = seg_unit_avail_r[0] && (!i_constrained || flags[seg_lane_r]);
    end
  end

  // corner load: the line sample left of the CTB's first column, unless the CTB to the left saved it
  assign corner_rd_en  = corner_active_r && corner_step_r != 2'd3 && i_avail_up_left;
  assign o_corner_done = corner_active_r && corner_step_r == 2'd3;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corner_active_r   <= 1'b0;
      corner_step_r     <= '0;
      corner_rd_valid_r <= 1'b0;
      prev_valid_r      <= 1'b0;
    end else begin
      corner_rd_valid_r <= corner_rd_en;
      if (i_corner_start) begin
        corner_active_r <= 1'b1;
        corner_step_r   <= '0;
      end else if (corner_active_r) begin
        corner_step_r <= corner_step_r + 1'b1;
        if (corner_step_r == 2'd3) begin
          corner_active_r <= 1'b0;
        end
      end
      if (i_handover) begin
        prev_valid_r <= 1'b1;
      end
      if (i_pic_end) begin
        prev_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (corner_rd_en) begin
      corner_rd_plane_r <= corner_step_r;
    end
    if (corner_rd_valid_r) begin
      corner_r[corner_rd_plane_r]       <= line_rd_data.sample[3];
      corner_intra_r[corner_rd_plane_r] <= line_rd_data.intra[1];
    end
    if (o_corner_done && prev_valid_r && prev_x_r + 1'b1 == i_ctb_x && prev_y_r == i_ctb_y) begin
      corner_r       <= corner_save_r;
      corner_intra_r <= corner_save_intra_r;
    end
    if (i_handover) begin
      prev_x_r <= i_ctb_x;
      prev_y_r <= i_ctb_y;
    end
  end

  // copy-out of the right column and the bottom row
  assign copy_issue  = copy_phase_r != COPY_DONE;
  assign o_copy_done = copy_phase_r == COPY_DONE && !copy_rd_valid_r && !i_copy_start;

  always_comb begin
    logic [6:0] plane_size;
    logic [6:0] plane_rows;
    logic [6:0] plane_columns;
    plane_size     = copy_plane_r == COMP_Y ? i_ctb_size : i_ctb_size >> 1;
    plane_rows     = copy_plane_r == COMP_Y ? i_rows_in_pic : i_rows_in_pic >> 1;
    plane_columns  = copy_plane_r == COMP_Y ? i_columns_in_pic : i_columns_in_pic >> 1;
    copy_steps     = 4'((int'(plane_size) >> 2) - 1);
    copy_read_buf  = 1'b0;
    copy_read_line = 1'b0;
    copy_x         = '0;
    copy_y         = '0;
    case (copy_phase_r)
      COPY_CORNER: begin
        // old line sample above the CTB's last column, the corner of the CTB to its right
        copy_read_line = i_ctb_y != '0 && i_columns_in_pic == i_ctb_size;
      end
      COPY_LEFT: begin
        copy_x        = 6'(plane_size - 7'd1);
        copy_y        = {copy_step_r, 2'b00};
        copy_read_buf = {1'b0, copy_step_r, 2'b00} < plane_rows && i_columns_in_pic == i_ctb_size;
      end
      COPY_LINE: begin
        copy_x        = {copy_step_r, 2'b00};
        copy_y        = 6'(plane_size - 7'd1);
        copy_read_buf = {1'b0, copy_step_r, 2'b00} < plane_columns && i_rows_in_pic == i_ctb_size;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_phase_r    <= COPY_DONE;
      copy_rd_valid_r <= 1'b0;
    end else begin
      copy_rd_valid_r <= copy_issue && (copy_read_buf || copy_read_line);
      if (i_copy_start) begin
        copy_phase_r <= COPY_CORNER;
        copy_plane_r <= COMP_Y;
        copy_step_r  <= '0;
      end else if (copy_issue) begin
        if (copy_phase_r == COPY_CORNER || copy_step_r == copy_steps) begin
          copy_step_r <= '0;
          if (copy_plane_r == COMP_CR) begin
            copy_plane_r <= COMP_Y;
            copy_phase_r <= copy_phase_e'(copy_phase_r + 1'b1);
          end else begin
            copy_plane_r <= comp_e'(copy_plane_r + 1'b1);
          end
        end else begin
          copy_step_r <= copy_step_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (copy_issue) begin
      copy_rd_phase_r <= copy_phase_r;
      copy_rd_plane_r <= copy_plane_r;
      copy_rd_step_r  <= copy_step_r;
    end
    if (copy_rd_valid_r && copy_rd_phase_r == COPY_CORNER) begin
      corner_save_r[copy_rd_plane_r]       <= line_rd_data.sample[3];
      corner_save_intra_r[copy_rd_plane_r] <= line_rd_data.intra[1];
    end
  end

  // port selection: reference reads, corner load, copy-out reads and writes
  always_comb begin
    logic [3:0] copy_units;
    logic [3:0] unit;
    store_word_t word;
    word            = '0;
    copy_units      = '0;
    unit            = '0;
    o_buf_rd_en     = ref_buf_rd;
    o_buf_rd_plane  = i_req.plane;
    o_buf_rd_x      = 6'(i_req.x);
    o_buf_rd_y      = 6'(i_req.y);
    o_buf_rd_column = i_req.column;
    line_rd_en      = ref_line_rd;
    line_rd_addr    = line_index(i_req.plane, i_origin_x, i_req.x);
    left_rd_en      = ref_left_rd;
    left_rd_addr    = left_index(i_req.plane, i_req.y[5:2]);
    line_wr_en      = 1'b0;
    line_wr_addr    = '0;
    line_wr_data    = '0;
    left_wr_en      = 1'b0;
    left_wr_addr    = '0;
    left_wr_data    = '0;

    if (corner_rd_en) begin
      line_rd_en   = 1'b1;
      line_rd_addr = line_index(comp_e'(corner_step_r), i_origin_x, -8'sd4);
    end

    if (copy_issue && copy_phase_r == COPY_CORNER) begin
      line_rd_en   = copy_read_line;
      line_rd_addr = line_index(copy_plane_r, i_origin_x,
                                signed'(copy_plane_r == COMP_Y ? {1'b0, i_ctb_size - 7'd4} : {1'b0, (i_ctb_size >> 1) - 7'd4}));
    end
    if (copy_issue && copy_phase_r != COPY_CORNER) begin
      o_buf_rd_en     = copy_read_buf;
      o_buf_rd_plane  = copy_plane_r;
      o_buf_rd_x      = copy_x;
      o_buf_rd_y      = copy_y;
      o_buf_rd_column = copy_phase_r == COPY_LEFT;
    end

    // copy-out writes, one cycle after the reads
    if (copy_rd_valid_r && copy_rd_phase_r != COPY_CORNER) begin
      for (int i = 0; i < 4; i++) begin
        word.sample[i] = i_buf_rd_data[i];
      end
      copy_units = 4'((int'(i_ctb_size) >> 2) - 1);
      for (int h = 0; h < 2; h++) begin
        // luma unit of each pair of samples
        if (copy_rd_plane_r == COMP_Y) begin
          unit = copy_rd_step_r;
        end else begin
          unit = 4'({copy_rd_step_r, 1'b0} + 5'(h));
        end
        if (copy_rd_phase_r == COPY_LEFT) begin
          word.intra[h] = i_intra[unit][copy_units];
        end else begin
          word.intra[h] = i_intra[copy_units][unit];
        end
      end
      if (copy_rd_phase_r == COPY_LEFT) begin
        left_wr_en   = 1'b1;
        left_wr_addr = left_index(copy_rd_plane_r, copy_rd_step_r);
        left_wr_data = word;
      end else begin
        line_wr_en   = 1'b1;
        line_wr_addr = line_index(copy_rd_plane_r, i_origin_x, signed'({2'b00, copy_rd_step_r, 2'b00}));
        line_wr_data = word;
      end
    end
  end

`ifndef SYNTHESIS
  // the three users of the stores take turns
  property p_one_user;
    @(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({i_req_valid, corner_active_r, copy_issue || copy_rd_valid_r});
  endproperty
  assert property (p_one_user);

  property p_line_inside;
    @(posedge i_clk) disable iff (!i_rst_n) line_rd_en |-> int'(line_rd_addr) < LINE_DEPTH;
  endproperty
  assert property (p_line_inside);
`endif

endmodule
