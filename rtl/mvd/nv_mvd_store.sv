module nv_mvd_store
  import nv_pkg::*;
  import nv_mvd_pkg::*;
#(
  parameter int unsigned LINE_DEPTH   = 1024,
  parameter int unsigned COLUMN_DEPTH = 544
) (
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic [2:0]                      i_log2_ctb,
  input  logic [X_W-1:0]                  i_width,
  input  logic [Y_W-1:0]                  i_height,
  input  logic [X_W-1:0]                  i_ctb_x0,
  input  logic [Y_W-1:0]                  i_ctb_y0,
  // bank of the CTB whose PUs run; the other bank holds the CTB of the pass
  input  logic                            i_bank,
  input  logic                            i_ctu_open,
  input  logic                            i_pass_start,
  input  logic                            i_left_in_pass,
  // PU writer
  input  logic                            i_wr_start,
  input  motion_t                         i_wr_motion,
  /* verilator lint_off UNUSEDSIGNAL */
  input  cu_pu_t                          i_wr_pu,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                            o_wr_active,
  output logic                            o_wr_free,
  // PU neighbour reads
  input  nbr_src_e                        i_rd_src,
  input  logic [9:0]                      i_rd_addr,
  output motion_t                         o_rd_motion,
  output logic [UNITS*UNITS-1:0]          o_decoded,
  // pass
  output logic [UNITS*UNITS-1:0]          o_pass_map,
  output logic                            o_store_busy,
  output logic                            o_line_busy,
  output logic                            o_column_busy,
  input  logic                            i_pass_store_rd_en,
  input  logic [UNIT_IDX_W-1:0]           i_pass_store_addr,
  output motion_t                         o_pass_store_q,
  input  logic                            i_pass_line_rd_en,
  input  logic [$clog2(LINE_DEPTH)-1:0]   i_pass_line_rd_addr,
  output motion_t                         o_line_q,
  input  logic                            i_pass_column_rd_en,
  input  logic [$clog2(COLUMN_DEPTH)-1:0] i_pass_column_rd_addr,
  output motion_t                         o_column_q,
  input  logic                            i_line_wr_en,
  input  logic [$clog2(LINE_DEPTH)-1:0]   i_line_wr_addr,
  input  logic                            i_column_wr_en,
  input  logic [$clog2(COLUMN_DEPTH)-1:0] i_column_wr_addr,
  input  motion_t                         i_wr_data,
  input  logic                            i_corner_en,
  input  motion_t                         i_corner
);

  localparam int unsigned LINE_W   = $clog2(LINE_DEPTH);
  localparam int unsigned COLUMN_W = $clog2(COLUMN_DEPTH);

  logic [UNITS*UNITS-1:0] inter_map_r [2];
  motion_t                write_motion_r;
  logic [3:0]             write_r_r;
  logic [3:0]             write_k_r;
  logic                   wr_active_r;
  logic                   wr_last;
  logic [3:0]             wr_r_first_r;
  logic [3:0]             wr_r_last_r;
  logic [3:0]             wr_k_first_r;
  logic [3:0]             wr_k_last_r;
  logic                   fwd_valid_r;
  logic [7:0]             rd_addr_r;
  logic                   fwd_hit;
  logic [UNITS*UNITS-1:0] fwd_map;
  motion_t                corner_r;
  logic                   corner_valid_r;

  // PU rectangle in 4x4 units, clipped to the picture
  logic [X_W-1:0] pu_right;
  logic [Y_W-1:0] pu_bottom;
  logic [3:0]     write_r_first;
  logic [3:0]     write_r_last;
  logic [3:0]     write_k_first;
  logic [3:0]     write_k_last;

  assign pu_right      = i_ctb_x0 + X_W'(i_wr_pu.pu_x) + X_W'(i_wr_pu.pu_w);
  assign pu_bottom     = i_ctb_y0 + Y_W'(i_wr_pu.pu_y) + Y_W'(i_wr_pu.pu_h);
  assign write_k_first = i_wr_pu.pu_x[5:2];
  assign write_r_first = i_wr_pu.pu_y[5:2];
  assign write_k_last  = pu_right > i_width ? 4'(((i_width - i_ctb_x0) >> 2) - 1'b1)
                                            : 4'(((7'(i_wr_pu.pu_x) + i_wr_pu.pu_w) >> 2) - 1'b1);
  assign write_r_last  = pu_bottom > i_height ? 4'(((i_height - i_ctb_y0) >> 2) - 1'b1)
                                              : 4'(((7'(i_wr_pu.pu_y) + i_wr_pu.pu_h) >> 2) - 1'b1);

  assign wr_last     = wr_active_r && write_r_r == wr_r_last_r && write_k_r == wr_k_last_r;
  assign o_wr_active = wr_active_r;
  assign o_wr_free   = !wr_active_r || wr_last;

  // reads of the left CTB while its pass runs: the column from its store bank, the corner from the line
  logic [3:0]            last_unit;
  logic                  left_from_bank;
  logic                  corner_from_line;
  logic                  pu_store_rd;
  logic                  pu_line_rd;
  logic                  pu_column_rd;
  logic [UNIT_IDX_W-1:0] left_addr;

  assign last_unit        = 4'((5'd1 << (i_log2_ctb - 3'd2)) - 5'd1);
  assign left_from_bank   = i_rd_src == SRC_COLUMN && i_left_in_pass;
  assign corner_from_line = i_rd_src == SRC_CORNER && i_left_in_pass && !corner_valid_r;
  assign pu_store_rd      = i_rd_src == SRC_STORE && !fwd_map[UNIT_IDX_W'(i_rd_addr)];
  assign pu_line_rd       = i_rd_src == SRC_LINE || corner_from_line;
  assign pu_column_rd     = i_rd_src == SRC_COLUMN && !i_left_in_pass;
  assign left_addr        = {i_rd_addr[3:0] & last_unit, last_unit};

  assign o_store_busy  = left_from_bank;
  assign o_line_busy   = pu_line_rd;
  assign o_column_busy = pu_column_rd;

  // two CTU store banks, one written by the PUs and one read by the pass
  motion_t store_q [2];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic                  front;
    logic                  rd_en;
    logic [UNIT_IDX_W-1:0] rd_addr;

    assign front   = i_bank == 1'(b);
    assign rd_en   = front ? pu_store_rd : (left_from_bank || i_pass_store_rd_en);
    assign rd_addr = front ? UNIT_IDX_W'(i_rd_addr) : (left_from_bank ? left_addr : i_pass_store_addr);

    nv_ram_1r1w #(
      .WIDTH(MOTION_W),
      .DEPTH(UNITS * UNITS)
    ) u_store (
      .i_clk(i_clk),
      .i_rd_en(rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(store_q[b]),
      .i_wr_en(front && wr_active_r),
      .i_wr_addr({write_r_r, write_k_r}),
      .i_wr_data(write_motion_r)
    );
  end

  nv_ram_1r1w #(
    .WIDTH(MOTION_W),
    .DEPTH(LINE_DEPTH)
  ) u_line (
    .i_clk(i_clk),
    .i_rd_en(pu_line_rd || i_pass_line_rd_en),
    .i_rd_addr(pu_line_rd ? LINE_W'(i_rd_addr) : i_pass_line_rd_addr),
    .o_rd_data(o_line_q),
    .i_wr_en(i_line_wr_en),
    .i_wr_addr(i_line_wr_addr),
    .i_wr_data(i_wr_data)
  );

  nv_ram_1r1w #(
    .WIDTH(MOTION_W),
    .DEPTH(COLUMN_DEPTH)
  ) u_column (
    .i_clk(i_clk),
    .i_rd_en(pu_column_rd || i_pass_column_rd_en),
    .i_rd_addr(pu_column_rd ? COLUMN_W'(i_rd_addr) : i_pass_column_rd_addr),
    .o_rd_data(o_column_q),
    .i_wr_en(i_column_wr_en),
    .i_wr_addr(i_column_wr_addr),
    .i_wr_data(i_wr_data)
  );

  assign o_pass_store_q = store_q[~i_bank];
  assign o_pass_map     = inter_map_r[~i_bank];
  assign o_decoded      = inter_map_r[i_bank] | fwd_map;

  // units of the PU being written are read from the writer, and the store read is not made
  assign fwd_hit = fwd_valid_r && rd_addr_r[7:4] >= wr_r_first_r && rd_addr_r[7:4] <= wr_r_last_r
                   && rd_addr_r[3:0] >= wr_k_first_r && rd_addr_r[3:0] <= wr_k_last_r;

  always_comb begin
    fwd_map = '0;
    for (int row = 0; row < UNITS; row++) begin
      for (int column = 0; column < UNITS; column++) begin
        if (fwd_valid_r && 4'(row) >= wr_r_first_r && 4'(row) <= wr_r_last_r && 4'(column) >= wr_k_first_r
            && 4'(column) <= wr_k_last_r) begin
          fwd_map[row * UNITS + column] = 1'b1;
        end
      end
    end
  end

  // read data one cycle after the request
  nbr_src_e src_r;
  logic     left_from_bank_r;
  logic     left_inter_r;
  logic     corner_from_line_r;
  logic     bank_r;

  always_ff @(posedge i_clk) begin
    src_r              <= i_rd_src;
    left_from_bank_r   <= left_from_bank;
    left_inter_r       <= inter_map_r[~i_bank][left_addr];
    corner_from_line_r <= corner_from_line;
    bank_r             <= i_bank;
    rd_addr_r          <= i_rd_addr[7:0];
  end

  always_comb begin
    case (src_r)
      SRC_STORE:  o_rd_motion = fwd_hit ? write_motion_r : store_q[bank_r];
      SRC_LINE:   o_rd_motion = o_line_q;
      SRC_COLUMN: o_rd_motion = !left_from_bank_r ? o_column_q : left_inter_r ? store_q[~bank_r] : '0;
      SRC_CORNER: o_rd_motion = corner_from_line_r ? o_line_q : corner_r;
      default:    o_rd_motion = '0;
    endcase
  end

  // writer: one 4x4 unit a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_active_r    <= 1'b0;
      fwd_valid_r    <= 1'b0;
      corner_valid_r <= 1'b0;
      inter_map_r[0] <= '0;
      inter_map_r[1] <= '0;
    end else begin
      if (i_ctu_open) begin
        inter_map_r[i_bank] <= '0;
      end else if (wr_active_r) begin
        inter_map_r[i_bank][{write_r_r, write_k_r}] <= 1'b1;
      end
      if (i_ctu_open) begin
        fwd_valid_r <= 1'b0;
      end else if (i_wr_start) begin
        fwd_valid_r <= 1'b1;
      end
      if (i_wr_start) begin
        wr_active_r <= 1'b1;
      end else if (wr_last) begin
        wr_active_r <= 1'b0;
      end
      if (i_pass_start) begin
        corner_valid_r <= 1'b0;
      end else if (i_corner_en) begin
        corner_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_start) begin
      write_motion_r <= i_wr_motion;
      write_r_r      <= write_r_first;
      write_k_r      <= write_k_first;
      wr_r_first_r   <= write_r_first;
      wr_r_last_r    <= write_r_last;
      wr_k_first_r   <= write_k_first;
      wr_k_last_r    <= write_k_last;
    end else if (wr_active_r) begin
      if (write_k_r == wr_k_last_r) begin
        write_k_r <= wr_k_first_r;
        write_r_r <= write_r_r + 1'b1;
      end else begin
        write_k_r <= write_k_r + 1'b1;
      end
    end
    if (i_corner_en) begin
      corner_r <= i_corner;
    end
  end

  // the small build's line and column use fewer address bits
  logic unused_bits;
  assign unused_bits = ^{i_rd_addr};

`ifndef SYNTHESIS
  property p_write_inside;
    @(posedge i_clk) disable iff (!i_rst_n) wr_active_r |-> (write_r_r <= wr_r_last_r && write_k_r <= wr_k_last_r);
  endproperty
  assert property (p_write_inside);

  property p_writer_one;
    @(posedge i_clk) disable iff (!i_rst_n) i_wr_start |-> o_wr_free;
  endproperty
  assert property (p_writer_one);

  // a CTB's bank changes hands only with its writes done
  property p_hand_off_written;
    @(posedge i_clk) disable iff (!i_rst_n) i_pass_start |-> !wr_active_r;
  endproperty
  assert property (p_hand_off_written);

  // the pass and a PU read never take one port in the same cycle
  property p_one_reader;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(left_from_bank && i_pass_store_rd_en) && !(pu_line_rd && i_pass_line_rd_en)
      && !(pu_column_rd && i_pass_column_rd_en);
  endproperty
  assert property (p_one_reader);
`endif

endmodule
