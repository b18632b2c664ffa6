module nv_intra_ref
  import nv_pkg::*;
  import nv_intra_pkg::*;
#(
  parameter int unsigned SW = 10
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  // block to prepare
  input  logic                  i_start,
  input  comp_e                 i_plane,
  input  logic [5:0]            i_px,
  input  logic [5:0]            i_py,
  input  logic [2:0]            i_log2,
  input  logic [5:0]            i_mode,
  input  logic [6:0]            i_plane_size,
  input  logic [3:0]            i_bit_depth,
  input  logic                  i_strong_enabled,
  // the one 4x4 block of the plane not yet written when the fetch starts, whose samples are forwarded
  input  logic                  i_pend_valid,
  input  logic [5:0]            i_pend_px,
  input  logic [5:0]            i_pend_py,
  input  logic                  i_abort,
  output logic                  o_busy,
  output logic                  o_free,
  output logic                  o_fetch_next,
  output logic                  o_done,
  // last 4x4 block written in each plane
  input  logic [2:0]            i_fwd_done,
  input  logic [2:0][5:0]       i_fwd_px,
  input  logic [2:0][5:0]       i_fwd_py,
  input  logic [2:0][3:0][SW-1:0] i_fwd_column,
  input  logic [2:0][3:0][SW-1:0] i_fwd_row,
  // segment reads, answered in the next cycle
  output logic                  o_req_valid,
  output seg_req_t              o_req,
  input  logic [3:0][SW-1:0]    i_seg_data,
  input  logic [3:0]            i_seg_avail,
  // prepared references: index 0 is the corner, index k the k-th sample from it
  output logic [64:0][SW-1:0]   o_top,
  output logic [64:0][SW-1:0]   o_left,
  output logic [31:0][SW-1:0]   o_neg,
  output logic [SW-1:0]         o_dc
);

  typedef logic [SW-1:0] pix_t;

  typedef enum logic [3:0] {
    ST_IDLE   = 4'd0,
    ST_FETCH  = 4'd1,
    ST_LAST   = 4'd2,
    ST_FILTER = 4'd4,
    ST_DC_SUM = 4'd5,
    ST_DC_DIV = 4'd6,
    ST_DC_ADD = 4'd9,
    ST_PROJ   = 4'd7,
    ST_DONE   = 4'd8,
    ST_WAIT   = 4'd10
  } state_e;

  typedef enum logic [1:0] {
    PART_LEFT   = 2'd0,
    PART_CORNER = 2'd1,
    PART_TOP    = 2'd2
  } part_e;

  state_e      state_r;
  state_e      state_nxt;

  // block parameters
  comp_e       plane_r;
  logic [5:0]  px_r;
  logic [5:0]  py_r;
  logic [2:0]  log2_r;
  logic [5:0]  mode_r;
  logic [6:0]  plane_size_r;
  logic [3:0]  depth_r;
  logic        strong_enabled_r;
  logic        pend_valid_r;
  logic [5:0]  pend_px_r;
  logic [5:0]  pend_py_r;

  // request sequencing
  logic [5:0]  req_count_r;
  logic [5:0]  req_count_nxt;
  logic        resp_valid_r;
  part_e       resp_part_r;
  logic [3:0]  resp_seg_r;
  logic [3:0]  seg_last;
  part_e       req_part;
  logic [3:0]  req_seg;

  // references and substitution state
  pix_t [64:0] top_r;
  pix_t [64:0] left_r;
  pix_t [31:0] neg_r;
  logic [64:0] top_filled_r;
  logic [64:0] left_filled_r;
  logic        seen_r;
  pix_t        first_r;
  pix_t        last_r;
  pix_t        dc_r;
  logic [SW+5:0] dc_top_r;
  logic [SW+5:0] dc_left_r;
  logic [3:0][SW+2:0] dc_top_part_r;
  logic [3:0][SW+2:0] dc_left_part_r;
  logic [5:0]  proj_k_r;
  logic [5:0]  proj_count_r;
  logic [3:0][18:0] proj_product_r;

  // a 4x4 block keeps its segments as read, with their availability and whether they lie in the pending
  // block, and substitutes them in one step once the pending block is written
  logic        four;
  logic [3:0]  resp_pend_r;
  logic [3:0]  req_pend;
  pix_t [8:0]  four_left_r;
  pix_t [8:0]  four_top_r;
  logic [8:0]  four_left_avail_r;
  logic [8:0]  four_top_avail_r;
  logic [8:0]  four_left_pend_r;
  logic [8:0]  four_top_pend_r;
  pix_t [8:0]  four_left;
  pix_t [8:0]  four_top;
  logic [8:0]  four_left_avail;
  logic [8:0]  four_top_avail;
  logic [8:0]  four_left_pend;
  logic [8:0]  four_top_pend;
  logic        pend_written;
  logic        fwd_done;
  logic [5:0]  fwd_px;
  logic [5:0]  fwd_py;
  pix_t [3:0]  fwd_column;
  pix_t [3:0]  fwd_row;
  logic        resolve_ready;
  logic        resolve;
  pix_t [16:0] resolved;

  logic [6:0]  size;
  logic        vertical;
  logic signed [6:0] angle;
  logic [12:0] inv;
  logic        filter_flag;
  logic        strong_flag;
  logic        project;

  assign size     = 7'd1 << log2_r;
  assign four    = log2_r == 3'd2;
  assign vertical = mode_r >= 6'd18;
  assign angle    = angle_of(mode_r);
  assign inv      = inv_angle_of(mode_r);
  assign seg_last = 4'((int'(size) >> 1) - 1);
  // negative angles extend the main reference with projected side samples
  assign project  = angle < 0 && ((int'(size) * int'(angle)) >>> 5) < -1;

  // filtering decision of the standard's 8.4.4.2.3
  always_comb begin
    int dist_vertical;
    int dist_horizontal;
    int min_dist;
    int threshold;
    int limit;
    int corner_sum;
    dist_vertical   = int'(mode_r) > 26 ? int'(mode_r) - 26 : 26 - int'(mode_r);
    dist_horizontal = int'(mode_r) > 10 ? int'(mode_r) - 10 : 10 - int'(mode_r);
    min_dist        = dist_vertical < dist_horizontal ? dist_vertical : dist_horizontal;
    case (log2_r)
      3'd3:    threshold = 7;
      3'd4:    threshold = 1;
      default: threshold = 0;
    endcase
    filter_flag = plane_r == COMP_Y && mode_r != 6'd1 && log2_r != 3'd2 && min_dist > threshold;
    limit       = 1 << (int'(depth_r) - 5);
    corner_sum  = int'(top_r[0]) + int'(top_r[64]) - 2 * int'(top_r[32]);
    strong_flag = strong_enabled_r && log2_r == 3'd5 && (corner_sum < 0 ? -corner_sum : corner_sum) < limit;
    corner_sum  = int'(left_r[0]) + int'(left_r[64]) - 2 * int'(left_r[32]);
    strong_flag = strong_flag && (corner_sum < 0 ? -corner_sum : corner_sum) < limit;
  end

  // scan order: left column bottom up, the corner, then the top row left to right
  always_comb begin
    req_part = PART_LEFT;
    req_seg  = '0;
    if (req_count_r <= 6'(seg_last)) begin
      req_part = PART_LEFT;
      req_seg  = seg_last - 4'(req_count_r);
    end else if (req_count_r == 6'(seg_last) + 6'd1) begin
      req_part = PART_CORNER;
    end else begin
      req_part = PART_TOP;
      req_seg  = 4'(req_count_r - 6'(seg_last) - 6'd2);
    end
  end

  always_comb begin
    logic [6:0] along;
    logic signed [8:0] sample_x;
    logic signed [8:0] sample_y;
    o_req_valid = state_r == ST_FETCH;
    o_req       = '0;
    o_req.plane = plane_r;
    along       = {req_seg, 2'b00} + 7'd0;
    case (req_part)
      PART_LEFT: begin
        o_req.column = 1'b1;
        o_req.x      = 8'(signed'({2'b00, px_r})) - 8'sd1;
        o_req.y      = 8'(py_r) + 8'(along);
        if (px_r == '0) begin
          o_req.src = SRC_LEFT;
        end else begin
          o_req.src = SRC_CTB;
        end
        if (7'(py_r) + along >= plane_size_r) begin
          o_req.src = SRC_NONE;
        end
      end
      PART_CORNER: begin
        o_req.x    = 8'(signed'({2'b00, px_r})) - 8'sd1;
        o_req.y    = 8'(signed'({2'b00, py_r})) - 8'sd1;
        o_req.lane = 2'd3;
        if (px_r == '0 && py_r == '0) begin
          o_req.src  = SRC_CORNER;
          o_req.lane = 2'd0;
        end else if (px_r == '0) begin
          o_req.src    = SRC_LEFT;
          o_req.column = 1'b1;
          o_req.y      = 8'({py_r[5:2], 2'b00}) - 8'sd4;
        end else if (py_r == '0) begin
          o_req.src = SRC_LINE;
          o_req.x   = 8'({px_r[5:2], 2'b00}) - 8'sd4;
        end else begin
          o_req.src  = SRC_CTB;
          o_req.lane = 2'd0;
        end
      end
      default: begin
        o_req.x = 8'(px_r) + 8'(along);
        o_req.y = 8'(signed'({2'b00, py_r})) - 8'sd1;
        if (py_r == '0) begin
          o_req.src = SRC_LINE;
        end else begin
          o_req.src = SRC_CTB;
        end
        if (py_r != '0 && 7'(px_r) + along >= plane_size_r) begin
          o_req.src = SRC_NONE;
        end
      end
    endcase

    // lanes that fall in the pending block
    for (int i = 0; i < 4; i++) begin
      sample_x    = 9'(o_req.x) + (o_req.column ? 9'sd0 : 9'(i));
      sample_y    = 9'(o_req.y) + (o_req.column ? 9'(i) : 9'sd0);
      req_pend[i] = pend_valid_r && o_req.src == SRC_CTB && (req_part != PART_CORNER || i == 0)
                    && sample_x >= 9'(pend_px_r) && sample_x < 9'(pend_px_r) + 9'sd4
                    && sample_y >= 9'(pend_py_r) && sample_y < 9'(pend_py_r) + 9'sd4;
    end
    o_req.forwarded = req_pend;
  end

  // segments of a 4x4 block, the one landing in this cycle included
  always_comb begin
    four_left       = four_left_r;
    four_top        = four_top_r;
    four_left_avail = four_left_avail_r;
    four_top_avail  = four_top_avail_r;
    four_left_pend  = four_left_pend_r;
    four_top_pend   = four_top_pend_r;
    if (resp_valid_r) begin
      for (int i = 0; i < 4; i++) begin
        case (resp_part_r)
          PART_LEFT: begin
            four_left[1 + 4 * int'(resp_seg_r[0]) + i]       = i_seg_data[i];
            four_left_avail[1 + 4 * int'(resp_seg_r[0]) + i] = i_seg_avail[i] || resp_pend_r[i];
            four_left_pend[1 + 4 * int'(resp_seg_r[0]) + i]  = resp_pend_r[i];
          end
          PART_TOP: begin
            four_top[1 + 4 * int'(resp_seg_r[0]) + i]       = i_seg_data[i];
            four_top_avail[1 + 4 * int'(resp_seg_r[0]) + i] = i_seg_avail[i] || resp_pend_r[i];
            four_top_pend[1 + 4 * int'(resp_seg_r[0]) + i]  = resp_pend_r[i];
          end
          default: begin
            if (i == 0) begin
              four_left[0]       = i_seg_data[0];
              four_left_avail[0] = i_seg_avail[0] || resp_pend_r[0];
              four_left_pend[0]  = resp_pend_r[0];
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_free && i_start) begin
      four_left_pend_r <= '0;
      four_top_pend_r  <= '0;
    end else if (resp_valid_r && four) begin
      four_left_r       <= four_left;
      four_top_r        <= four_top;
      four_left_avail_r <= four_left_avail;
      four_top_avail_r  <= four_top_avail;
      four_left_pend_r  <= four_left_pend;
      four_top_pend_r   <= four_top_pend;
    end
  end

  // forwarded samples of the builder's plane
  always_comb begin
    fwd_done   = i_fwd_done[0];
    fwd_px     = i_fwd_px[0];
    fwd_py     = i_fwd_py[0];
    fwd_column = i_fwd_column[0];
    fwd_row    = i_fwd_row[0];
    for (int p = 1; p < 3; p++) begin
      if (int'(plane_r) == p) begin
        fwd_done   = i_fwd_done[p];
        fwd_px     = i_fwd_px[p];
        fwd_py     = i_fwd_py[p];
        fwd_column = i_fwd_column[p];
        fwd_row    = i_fwd_row[p];
      end
    end
  end

  assign pend_written  = fwd_done && fwd_px == pend_px_r && fwd_py == pend_py_r;
  assign resolve_ready = (four_left_pend == '0 && four_top_pend == '0) || pend_written;
  assign resolve       = four && (state_r == ST_LAST || state_r == ST_WAIT) && resolve_ready && !i_abort;

  // substitution of the standard's 8.4.4.2.2 over the 17 references in scan order, from the bottom of the
  // left column, with the samples of the pending block taken from its forwarded bottom row and right column
  always_comb begin
    pix_t [16:0] value;
    logic [16:0] avail;
    pix_t        first;
    pix_t        last;
    for (int k = 0; k < 9; k++) begin
      value[8 - k] = four_left[k];
      avail[8 - k] = four_left_avail[k];
      if (four_left_pend[k]) begin
        value[8 - k] = fwd_column[k == 0 ? 3 : (k - 1) % 4];
      end
    end
    for (int k = 1; k < 9; k++) begin
      value[8 + k] = four_top[k];
      avail[8 + k] = four_top_avail[k];
      if (four_top_pend[k]) begin
        value[8 + k] = fwd_row[(k - 1) % 4];
      end
    end
    first = pix_t'(1 << (int'(depth_r) - 1));
    for (int j = 16; j >= 0; j--) begin
      if (avail[j]) begin
        first = value[j];
      end
    end
    last = first;
    for (int j = 0; j < 17; j++) begin
      if (avail[j]) begin
        last = value[j];
      end
      resolved[j] = last;
    end
  end

  // state machine
  always_comb begin
    state_nxt     = state_r;
    req_count_nxt = req_count_r;
    case (state_r)
      ST_IDLE, ST_DONE: begin
        state_nxt = ST_IDLE;
        if (i_start) begin
          state_nxt     = ST_FETCH;
          req_count_nxt = '0;
        end
      end
      ST_FETCH: begin
        req_count_nxt = req_count_r + 1'b1;
        if (req_part == PART_TOP && req_seg == seg_last) begin
          state_nxt = ST_LAST;
        end
      end
      // the last segment lands in this cycle, with the fill of the samples before the first available one;
      // steps that do nothing for this block are skipped
      ST_LAST, ST_WAIT: begin
        if (four) begin
          state_nxt = resolve_ready ? ST_DONE : ST_WAIT;
        end else if (filter_flag) begin
          state_nxt = ST_FILTER;
        end else if (mode_r == 6'd1) begin
          state_nxt = ST_DC_SUM;
        end else if (project) begin
          state_nxt = ST_PROJ;
        end else begin
          state_nxt = ST_DONE;
        end
      end
      ST_FILTER: begin
        state_nxt = project ? ST_PROJ : ST_DONE;
      end
      ST_DC_SUM: begin
        state_nxt = ST_DC_ADD;
      end
      ST_DC_ADD: begin
        state_nxt = ST_DC_DIV;
      end
      ST_DC_DIV: begin
        state_nxt = ST_DONE;
      end
      ST_PROJ: begin
        if (proj_k_r + 6'd4 > proj_count_r) begin
          state_nxt = ST_DONE;
        end
      end
      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
    if (i_abort) begin
      state_nxt = ST_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      req_count_r  <= '0;
      resp_valid_r <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      req_count_r  <= req_count_nxt;
      resp_valid_r <= o_req_valid;
    end
  end

  assign o_busy       = state_r != ST_IDLE;
  assign o_free       = state_r == ST_IDLE || state_r == ST_DONE;
  assign o_fetch_next = state_r == ST_FETCH && !(req_part == PART_TOP && req_seg == seg_last);
  // done as the last step's results are written, one cycle ahead of the idle state
  assign o_done = state_r != ST_DONE && state_nxt == ST_DONE;

  always_ff @(posedge i_clk) begin
    if (i_start && o_free) begin
      pend_valid_r     <= i_pend_valid;
      pend_px_r        <= i_pend_px;
      pend_py_r        <= i_pend_py;
      plane_r          <= i_plane;
      px_r             <= i_px;
      py_r             <= i_py;
      log2_r           <= i_log2;
      mode_r           <= i_mode;
      plane_size_r     <= i_plane_size;
      depth_r          <= i_bit_depth;
      strong_enabled_r <= i_strong_enabled;
    end
    if (o_req_valid) begin
      resp_part_r <= req_part;
      resp_seg_r  <= req_seg;
      resp_pend_r <= req_pend;
    end
  end

  // substitution as the segments arrive, then the fill, filter, DC and projection steps
  always_ff @(posedge i_clk) begin
    if (o_free && i_start) begin
      seen_r        <= 1'b0;
      top_filled_r  <= '0;
      left_filled_r <= '0;
    end

    if (resp_valid_r && !four) begin
      logic  seen;
      pix_t  last;
      pix_t  first;
      logic [3:0] filled;
      pix_t [3:0] value;
      pix_t  fill;
      seen  = seen_r;
      last  = last_r;
      first = first_r;
      for (int step = 0; step < 4; step++) begin
        int lane;
        lane = resp_part_r == PART_LEFT ? 3 - step : step;
        if (resp_part_r == PART_CORNER && step > 0) begin
          lane = 0;
        end
        value[lane]  = i_seg_avail[lane] ? i_seg_data[lane] : last;
        filled[lane] = i_seg_avail[lane] || seen;
        if (resp_part_r != PART_CORNER || step == 0) begin
          if (i_seg_avail[lane]) begin
            if (!seen) begin
              first = i_seg_data[lane];
            end
            seen = 1'b1;
            last = i_seg_data[lane];
          end
        end
      end
      seen_r  <= seen;
      last_r  <= last;
      first_r <= first;
      fill    = seen ? first : pix_t'(1 << (int'(depth_r) - 1));
      for (int i = 0; i < 4; i++) begin
        case (resp_part_r)
          PART_LEFT: begin
            left_r[1 + 4 * int'(resp_seg_r) + i]        <= value[i];
            left_filled_r[1 + 4 * int'(resp_seg_r) + i] <= filled[i];
          end
          PART_TOP: begin
            top_r[1 + 4 * int'(resp_seg_r) + i]        <= value[i];
            top_filled_r[1 + 4 * int'(resp_seg_r) + i] <= filled[i];
          end
          default: begin
            if (i == 0) begin
              left_r[0]        <= value[0];
              top_r[0]         <= value[0];
              left_filled_r[0] <= filled[0];
              top_filled_r[0]  <= filled[0];
            end
          end
        endcase
      end
      // the last segment is the end of the top row; everything still unfilled takes the fill value
      if (state_r == ST_LAST) begin
        for (int k = 0; k < 65; k++) begin
          if (k >= 1 + 4 * int'(resp_seg_r) && k < 5 + 4 * int'(resp_seg_r)) begin
            if (!filled[(k + 3) % 4]) begin
              top_r[k] <= fill;
            end
          end else if (!top_filled_r[k]) begin
            top_r[k] <= fill;
          end
          if (!left_filled_r[k]) begin
            left_r[k] <= fill;
          end
        end
      end
    end

    if (state_r == ST_FILTER && filter_flag) begin
      int last_index;
      last_index = 2 * int'(size);
      if (strong_flag) begin
        for (int k = 1; k < 64; k++) begin
          top_r[k]  <= pix_t'(((64 - k) * int'(top_r[0]) + k * int'(top_r[64]) + 32) >> 6);
          left_r[k] <= pix_t'(((64 - k) * int'(left_r[0]) + k * int'(left_r[64]) + 32) >> 6);
        end
      end else begin
        for (int k = 1; k < 64; k++) begin
          if (k < last_index) begin
            top_r[k]  <= pix_t'((int'(top_r[k - 1]) + 2 * int'(top_r[k]) + int'(top_r[k + 1]) + 2) >> 2);
            left_r[k] <= pix_t'((int'(left_r[k - 1]) + 2 * int'(left_r[k]) + int'(left_r[k + 1]) + 2) >> 2);
          end
        end
        top_r[0]  <= pix_t'((int'(left_r[1]) + 2 * int'(top_r[0]) + int'(top_r[1]) + 2) >> 2);
        left_r[0] <= pix_t'((int'(left_r[1]) + 2 * int'(top_r[0]) + int'(top_r[1]) + 2) >> 2);
      end
    end

    // a 4x4 block projects its side references in the same step
    if (resolve) begin
      for (int k = 0; k < 9; k++) begin
        left_r[k] <= resolved[8 - k];
        top_r[k]  <= resolved[8 + k];
      end
      for (int k = 1; k <= 4; k++) begin
        logic [18:0] product;
        logic [3:0]  index;
        product = 19'(k) * 19'(inv) + 19'd128;
        index   = 4'(product >> 8);
        if (project && k <= -((4 * int'(angle)) >>> 5)) begin
          for (int source = 0; source < 9; source++) begin
            if (int'(index) == source) begin
              neg_r[32 - k] <= vertical ? resolved[8 - source] : resolved[8 + source];
            end
          end
        end
      end
    end

    // the projection's products k * invAngle + 128 are stepped by additions, to keep the multiply off the
    // path into neg_r
    if (state_r == ST_LAST) begin
      proj_k_r     <= 6'd1;
      proj_count_r <= project ? 6'(-((int'(size) * int'(angle)) >>> 5)) : '0;
      for (int i = 0; i < 4; i++) begin
        proj_product_r[i] <= 19'(i + 1) * 19'(inv) + 19'd128;
      end
    end

    // the DC sum takes two cycles, groups of eight references and then the four group sums, to keep the
    // adder tree within one clock
    if (state_r == ST_DC_SUM) begin
      for (int g = 0; g < 4; g++) begin
        logic [SW+2:0] top_group;
        logic [SW+2:0] left_group;
        top_group  = '0;
        left_group = '0;
        for (int k = 8 * g + 1; k <= 8 * g + 8; k++) begin
          if (k <= int'(size)) begin
            top_group  = top_group + (SW+3)'(top_r[k]);
            left_group = left_group + (SW+3)'(left_r[k]);
          end
        end
        dc_top_part_r[g]  <= top_group;
        dc_left_part_r[g] <= left_group;
      end
    end

    if (state_r == ST_DC_ADD) begin
      dc_top_r  <= (SW+6)'(dc_top_part_r[0]) + (SW+6)'(dc_top_part_r[1]) + (SW+6)'(dc_top_part_r[2])
                 + (SW+6)'(dc_top_part_r[3]);
      dc_left_r <= (SW+6)'(dc_left_part_r[0]) + (SW+6)'(dc_left_part_r[1]) + (SW+6)'(dc_left_part_r[2])
                 + (SW+6)'(dc_left_part_r[3]);
    end

    if (state_r == ST_DC_DIV) begin
      dc_r <= pix_t'(((SW+7)'(dc_top_r) + (SW+7)'(dc_left_r) + (SW+7)'(size)) >> (log2_r + 3'd1));
    end

    if (state_r == ST_PROJ) begin
      for (int i = 0; i < 4; i++) begin
        logic [5:0]  k;
        logic [10:0] index;
        k     = proj_k_r + 6'(i);
        index = 11'(proj_product_r[i] >> 8);
        if (k <= proj_count_r && index <= 11'd64) begin
          for (int source = 0; source < 65; source++) begin
            if (int'(index) == source) begin
              neg_r[32 - int'(k)] <= vertical ? left_r[source] : top_r[source];
            end
          end
        end
      end
      proj_k_r <= proj_k_r + 6'd4;
      for (int i = 0; i < 4; i++) begin
        proj_product_r[i] <= proj_product_r[i] + 19'({inv, 2'b00});
      end
    end
  end

  assign o_top  = top_r;
  assign o_left = left_r;
  assign o_neg  = neg_r;
  assign o_dc   = dc_r;

`ifndef SYNTHESIS
  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_free;
  endproperty
  assert property (p_start_when_idle);

  property p_block_fits;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> (i_log2 >= 3'd2 && i_log2 <= 3'd5);
  endproperty
  assert property (p_block_fits);

  // only a 4x4 block waits for a pending one, and the pending one is a 4x4 block of the same plane
  property p_pend_small;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_start && i_pend_valid |-> i_log2 == 3'd2 && i_pend_px[1:0] == 2'd0 && i_pend_py[1:0] == 2'd0;
  endproperty
  assert property (p_pend_small);

  // the stepped products equal k * invAngle + 128 for the four k of each projection step
  property p_proj_products;
    @(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_PROJ |-> proj_product_r[0] == 19'(proj_k_r) * 19'(inv) + 19'd128
                             && proj_product_r[1] == 19'(proj_k_r + 6'd1) * 19'(inv) + 19'd128
                             && proj_product_r[2] == 19'(proj_k_r + 6'd2) * 19'(inv) + 19'd128
                             && proj_product_r[3] == 19'(proj_k_r + 6'd3) * 19'(inv) + 19'd128;
  endproperty
  assert property (p_proj_products);
`endif

endmodule
