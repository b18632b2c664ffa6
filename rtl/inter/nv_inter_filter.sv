module nv_inter_filter
  import nv_pkg::*;
  import nv_inter_pkg::*;
#(
  parameter bit CHROMA = 1'b0
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_start,
  input  filter_job_t            i_job,
  input  line_map_t              i_map,
  input  logic [PLANE_LINES-1:0] i_line_ready,
  output logic                   o_rd_en_even,
  output logic                   o_rd_en_odd,
  output logic [BANK_ADDR_W-1:0] o_rd_addr_even,
  output logic [BANK_ADDR_W-1:0] o_rd_addr_odd,
  input  logic [255:0]           i_rd_even,
  input  logic [255:0]           i_rd_odd,
  output logic                   o_reads_done,
  output logic                   o_unlock_valid,
  output logic [PLANE_LINES-1:0] o_unlock_lines,
  output logic                   o_valid,
  output logic [3:0]             o_row,
  output logic [1:0]             o_strip,
  output inter_row_t             o_values,
  output logic                   o_done,
  output logic                   o_busy
);

  localparam int unsigned TAPS = CHROMA ? 4 : 8;

  // the job carries lookup fields this block does not read
  /* verilator lint_off UNUSEDSIGNAL */
  filter_job_t job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  line_map_t   map_r;
  logic        active_r;
  logic [4:0]  row_r;
  logic [1:0]  strip_r;
  logic        issue;
  logic        last_issue;

  // stage 0: rows, tiles and lines of this row of the strip
  logic signed [POS_W-1:0] y;
  logic [Y_W-1:0]          cy;
  logic [1:0]              tile_row;
  logic signed [POS_W-1:0] first_x;
  logic [X_W-1:0]          first_cx;
  logic [X_W+2:0]          first_byte;
  logic [TX_W-1:0]         first_tile;
  logic [1:0]              tile_col;
  logic                    second_used;
  logic [PLINE_W-1:0]      line_a;
  logic [PLINE_W-1:0]      line_b;
  logic                    lines_ready;
  logic [5:0]              lane_nxt [TAPS_IN];

  assign y           = job_r.y0 + POS_W'(row_r);
  assign cy          = clamp_y(y, job_r.plane_h);
  assign tile_row    = 2'((cy >> 3) - job_r.ty0);
  assign first_x     = job_r.x0 + POS_W'(CHROMA ? {strip_r, 2'b00} : {strip_r, 3'b000});
  assign first_cx    = clamp_x(first_x, job_r.plane_w);
  assign first_byte  = (X_W + 3)'(first_cx) << (int'(CHROMA) + int'(job_r.bytes2));
  assign first_tile  = TX_W'(first_byte >> 5);
  assign tile_col    = 2'(first_tile - job_r.tx0);
  assign second_used = tile_col != job_r.cols;
  assign line_a      = map_r[{tile_row, tile_col}];
  assign line_b      = map_r[{tile_row, 2'(tile_col + 1'b1)}];
  assign lines_ready = job_r.grey || (i_line_ready[line_a] && (!second_used || i_line_ready[line_b]));

  // a line is unlocked with its last row once no later strip reads its tile column
  logic signed [POS_W-1:0] next_first_x;
  logic [X_W+2:0]          next_first_byte;
  logic [TX_W-1:0]         next_first_tile;
  logic [Y_W-1:0]          next_cy;
  logic                    last_strip;
  logic                    tile_row_end;
  logic                    done_a;
  logic                    done_b;

  assign next_first_x    = first_x + POS_W'(CHROMA ? 4 : 8);
  assign next_first_byte = (X_W + 3)'(clamp_x(next_first_x, job_r.plane_w)) << (int'(CHROMA) + int'(job_r.bytes2));
  assign next_first_tile = TX_W'(next_first_byte >> 5);
  assign next_cy         = clamp_y(y + POS_W'(1), job_r.plane_h);
  assign last_strip      = strip_r == 2'(job_r.strips - 1'b1);
  assign tile_row_end    = row_r == job_r.rows - 1'b1 || (next_cy >> 3) != (cy >> 3);
  assign done_a          = tile_row_end && (last_strip || next_first_tile != first_tile);
  assign done_b          = tile_row_end && second_used && (last_strip || next_first_tile > first_tile + 1'b1);

  assign issue      = active_r && lines_ready;
  assign last_issue = row_r == job_r.rows - 1'b1 && strip_r == 2'(job_r.strips - 1'b1);

  // the bank of an unused second tile is not read, since its line may be filling
  assign o_rd_en_even   = issue && !job_r.grey && (!first_tile[0] || second_used);
  assign o_rd_en_odd    = issue && !job_r.grey && (first_tile[0] || second_used);
  assign o_rd_addr_even = bank_word(first_tile[0] ? line_b : line_a, cy[2:0]);
  assign o_rd_addr_odd  = bank_word(first_tile[0] ? line_a : line_b, cy[2:0]);

  always_comb begin
    for (int k = 0; k < TAPS_IN; k++) begin
      logic signed [POS_W-1:0] x;
      logic [X_W-1:0]          cx;
      logic [X_W+2:0]          byte_pos;
      if (CHROMA) begin
        x        = first_x + POS_W'(k >> 1);
        cx       = clamp_x(x, job_r.plane_w);
        byte_pos = (X_W + 3)'({cx, k[0]}) << int'(job_r.bytes2);
      end else begin
        x        = first_x + POS_W'(k);
        cx       = clamp_x(x, job_r.plane_w);
        byte_pos = (X_W + 3)'(cx) << int'(job_r.bytes2);
      end
      lane_nxt[k] = 6'(byte_pos - (X_W + 3)'({first_tile, 5'd0}));
    end
  end

  // per-stage copies of the job fields the datapath needs, since jobs follow each other without a gap
  typedef struct packed {
    logic       grey;
    logic       bytes2;
    logic [2:0] frac_x;
    logic [2:0] frac_y;
    logic [3:0] bit_depth;
    logic [4:0] row;
    logic [1:0] strip;
    logic       last;
  } stage_t;

  stage_t stage0;

  assign stage0 = '{grey: job_r.grey, bytes2: job_r.bytes2, frac_x: job_r.frac_x, frac_y: job_r.frac_y,
                    bit_depth: job_r.bit_depth, row: row_r, strip: strip_r, last: last_issue};

  // stage 1: sixteen samples from the two tile rows
  logic         s1_valid_r;
  stage_t       s1_r;
  logic         s1_swap_r;
  logic [5:0]   lane_r [TAPS_IN];
  logic [527:0] span;
  logic [SAMPLE_W-1:0] sample_nxt [TAPS_IN];

  assign span = s1_swap_r ? {16'd0, i_rd_even, i_rd_odd} : {16'd0, i_rd_odd, i_rd_even};

  always_comb begin
    for (int k = 0; k < TAPS_IN; k++) begin
      logic [15:0] word;
      word = span[8 * lane_r[k] +: 16];
      if (s1_r.grey) begin
        sample_nxt[k] = SAMPLE_W'(1) << (s1_r.bit_depth - 1'b1);
      end else if (s1_r.bytes2) begin
        sample_nxt[k] = SAMPLE_W'(word >> (5'd16 - 5'(s1_r.bit_depth)));
      end else begin
        sample_nxt[k] = SAMPLE_W'(word[7:0]);
      end
    end
  end

  // stage 2: horizontal products
  logic                s2_valid_r;
  stage_t              s2_r;
  logic [SAMPLE_W-1:0] sample_r [TAPS_IN];
  logic signed [17:0]  h_product_nxt [LANES][TAPS];

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      for (int t = 0; t < TAPS; t++) begin
        logic [SAMPLE_W-1:0] s;
        logic signed [7:0]   c;
        if (CHROMA) begin
          s = sample_r[2 * ((i >> 1) + t) + (i & 1)];
          c = chroma_tap(s2_r.frac_x, 2'(t));
        end else begin
          s = sample_r[i + t];
          c = luma_tap(s2_r.frac_x[1:0], 3'(t));
        end
        h_product_nxt[i][t] = 18'(c) * $signed({8'd0, s});
      end
    end
  end

  // stage 3: horizontal sums, or the sample itself at an integer position
  logic               s3_valid_r;
  stage_t             s3_r;
  logic signed [17:0] h_product_r [LANES][TAPS];
  logic [SAMPLE_W-1:0] centre_r [LANES];
  inter_row_t         h_nxt;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic signed [20:0] sum;
      sum = '0;
      for (int t = 0; t < TAPS; t++) begin
        sum += 21'(h_product_r[i][t]);
      end
      h_nxt[i] = s3_r.frac_x == '0 ? inter_t'(centre_r[i]) : inter_t'(sum >>> (s3_r.bit_depth - 4'd8));
    end
  end

  // stage 4: vertical window and products
  logic               s4_valid_r;
  stage_t             s4_r;
  inter_row_t         h_r;
  inter_row_t         win_r [8];
  inter_row_t         win [8];
  logic signed [24:0] v_product_nxt [LANES][TAPS];

  always_comb begin
    for (int n = 0; n < 7; n++) begin
      win[n] = win_r[n + 1];
    end
    win[7] = h_r;
    for (int i = 0; i < LANES; i++) begin
      for (int t = 0; t < TAPS; t++) begin
        logic signed [7:0] c;
        c = CHROMA ? chroma_tap(s4_r.frac_y, 2'(t)) : luma_tap(s4_r.frac_y[1:0], 3'(t));
        v_product_nxt[i][t] = 25'(c) * 25'(win[8 - TAPS + t][i]);
      end
    end
  end

  // stage 5: vertical sums and the shifts of 8.5.3.3.3
  logic               s5_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t             s5_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [24:0] v_product_r [LANES][TAPS];
  inter_row_t         v_centre_r;
  inter_row_t         v_nxt;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic signed [27:0] sum;
      sum = '0;
      for (int t = 0; t < TAPS; t++) begin
        sum += 28'(v_product_r[i][t]);
      end
      if (s5_r.frac_y != '0) begin
        v_nxt[i] = inter_t'(sum >>> (s5_r.frac_x != '0 ? 4'd6 : s5_r.bit_depth - 4'd8));
      end else if (s5_r.frac_x == '0) begin
        v_nxt[i] = inter_t'(v_centre_r[i] <<< (4'd14 - s5_r.bit_depth));
      end else begin
        v_nxt[i] = v_centre_r[i];
      end
    end
  end

  logic       out_valid_r;
  logic       out_last_r;
  logic [3:0] out_row_r;
  logic [1:0] out_strip_r;
  inter_row_t out_r;
  logic       reads_done_r;
  logic       unlock_valid_r;
  logic [PLANE_LINES-1:0] unlock_lines_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      s1_valid_r   <= 1'b0;
      s2_valid_r   <= 1'b0;
      s3_valid_r   <= 1'b0;
      s4_valid_r   <= 1'b0;
      s5_valid_r   <= 1'b0;
      out_valid_r  <= 1'b0;
      out_last_r   <= 1'b0;
      reads_done_r <= 1'b0;
      unlock_valid_r <= 1'b0;
    end else begin
      unlock_valid_r <= issue && !job_r.grey && (done_a || done_b);
      if (i_start) begin
        active_r <= 1'b1;
      end else if (issue && last_issue) begin
        active_r <= 1'b0;
      end
      reads_done_r <= issue && last_issue;
      s1_valid_r   <= issue;
      s2_valid_r   <= s1_valid_r;
      s3_valid_r   <= s2_valid_r;
      s4_valid_r   <= s3_valid_r;
      s5_valid_r   <= s4_valid_r && 32'(s4_r.row) >= TAPS - 1;
      out_valid_r  <= s5_valid_r;
      out_last_r   <= s5_valid_r && s5_r.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      job_r   <= i_job;
      map_r   <= i_map;
      row_r   <= '0;
      strip_r <= '0;
    end else if (issue) begin
      if (row_r == job_r.rows - 1'b1) begin
        row_r   <= '0;
        strip_r <= strip_r + 1'b1;
      end else begin
        row_r <= row_r + 1'b1;
      end
    end
    unlock_lines_r <= '0;
    if (issue && !job_r.grey) begin
      unlock_lines_r <= (done_a ? PLANE_LINES'(1) << line_a : '0) | (done_b ? PLANE_LINES'(1) << line_b : '0);
    end
    s1_r      <= stage0;
    s1_swap_r <= first_tile[0];
    for (int k = 0; k < TAPS_IN; k++) begin
      lane_r[k]   <= lane_nxt[k];
      sample_r[k] <= sample_nxt[k];
    end
    s2_r <= s1_r;
    s3_r <= s2_r;
    for (int i = 0; i < LANES; i++) begin
      centre_r[i] <= CHROMA ? sample_r[2 * ((i >> 1) + 1) + (i & 1)] : sample_r[i + 3];
      for (int t = 0; t < TAPS; t++) begin
        h_product_r[i][t] <= h_product_nxt[i][t];
        v_product_r[i][t] <= v_product_nxt[i][t];
      end
    end
    h_r  <= h_nxt;
    s4_r <= s3_r;
    if (s4_valid_r) begin
      win_r <= win;
    end
    s5_r       <= s4_r;
    v_centre_r <= win[CHROMA ? 5 : 3];
    out_row_r   <= 4'(s5_r.row - 5'(TAPS - 1));
    out_strip_r <= s5_r.strip;
    out_r       <= v_nxt;
  end

  assign o_reads_done   = reads_done_r;
  assign o_unlock_valid = unlock_valid_r;
  assign o_unlock_lines = unlock_lines_r;
  assign o_valid      = out_valid_r;
  assign o_row        = out_row_r;
  assign o_strip      = out_strip_r;
  assign o_values     = out_r;
  assign o_done       = out_last_r;
  assign o_busy       = active_r;

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r;
  endproperty
  assert property (p_start_idle);

  // every sample a used output needs lies in the tiles read for its row
  logic [3:0] last_lane;

  always_comb begin
    int left;
    left = int'(job_r.width) - (CHROMA ? 4 : 8) * int'(strip_r);
    if (CHROMA) begin
      last_lane = 4'(2 * (left > 4 ? 6 : left + 2) + 1);
    end else begin
      last_lane = 4'(left > 8 ? 14 : left + 6);
    end
  end

  property p_lanes_in_span;
    @(posedge i_clk) disable iff (!i_rst_n) (issue && !job_r.grey) |-> (second_used || lane_nxt[last_lane] < 6'd32);
  endproperty
  assert property (p_lanes_in_span);
`endif

endmodule
