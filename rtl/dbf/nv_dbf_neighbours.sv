module nv_dbf_neighbours
  import nv_pkg::*;
  import nv_dbf_pkg::*;
#(
  parameter int unsigned MAX_PIC_WIDTH  = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176
) (
  input  logic                i_clk,
  input  logic                i_rst_n,
  // CTB
  input  logic [X_W-1:0]      i_x0,
  input  logic [Y_W-1:0]      i_y0,
  // the edge words cover the CTB columns of 16x16 CTBs, so the top bit of ctb_x is unused
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [CTB_X_W-1:0]  i_ctb_x,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [6:0]          i_size,
  input  logic                i_groups_odd,
  input  logic [3:0]          i_chroma_groups,
  input  logic                i_tile_right,
  // prefill reads, data one cycle later
  input  logic [5:0]          i_step,
  input  logic                i_prefill_row_luma,
  input  logic                i_prefill_row_chroma,
  input  logic                i_prefill_col_luma,
  input  logic                i_prefill_col_chroma,
  input  logic                i_above_rd_en,
  input  logic                i_column_rd_en,
  output luma_word_t [3:0]    o_row_luma,
  output chroma_word_t [3:0]  o_row_chroma,
  output luma_word_t [3:0]    o_col_luma,
  output chroma_word_t [3:0]  o_col_chroma,
  output side_t               o_above,
  output column_entry_t       o_column,
  // write-back from the working-store banks, one cycle after their read
  input  logic [5:0]          i_wb_step,
  input  logic                i_wb_row_luma,
  input  logic                i_wb_col_luma,
  input  logic                i_wb_row_chroma,
  input  logic                i_wb_col_chroma,
  input  luma_word_t [7:0]    i_luma_rd_data,
  input  chroma_word_t [7:0]  i_chroma_rd_data,
  // side information of the CTB's bottom and right blocks
  input  logic                i_above_wr_en,
  input  logic [2:0]          i_above_wr_block,
  input  side_t               i_above_wr_data,
  input  logic                i_column_wr_en,
  input  logic [2:0]          i_column_wr_line,
  input  column_entry_t       i_column_wr_data
);

  localparam int unsigned ROW_LUMA_DEPTH   = MAX_PIC_WIDTH / 4;
  localparam int unsigned ROW_CHROMA_DEPTH = MAX_PIC_WIDTH / 8;
  localparam int unsigned COL_LUMA_DEPTH   = MAX_PIC_HEIGHT / 4;
  localparam int unsigned COL_CHROMA_DEPTH = MAX_PIC_HEIGHT / 8;
  localparam int unsigned ABOVE_DEPTH      = MAX_PIC_WIDTH / 8;
  localparam int unsigned COLUMN_DEPTH     = MAX_PIC_HEIGHT / 8;
  localparam int unsigned ROW_LUMA_AW      = $clog2(ROW_LUMA_DEPTH);
  localparam int unsigned ROW_CHROMA_AW    = $clog2(ROW_CHROMA_DEPTH);
  localparam int unsigned COL_LUMA_AW      = $clog2(COL_LUMA_DEPTH);
  localparam int unsigned COL_CHROMA_AW    = $clog2(COL_CHROMA_DEPTH);
  localparam int unsigned ABOVE_AW         = $clog2(ABOVE_DEPTH);
  localparam int unsigned COLUMN_AW        = $clog2(COLUMN_DEPTH);

  logic [3:0]                   row_luma_rd_en;
  logic [ROW_LUMA_AW-1:0]       row_luma_rd_addr;
  luma_word_t [3:0]             row_luma_rd_data;
  logic                         row_luma_wr_en;
  logic [ROW_LUMA_AW-1:0]       row_luma_wr_addr;
  luma_word_t [3:0]             row_luma_wr_data;
  logic                         row_chroma_rd_en;
  logic [ROW_CHROMA_AW-1:0]     row_chroma_rd_addr;
  chroma_word_t [3:0]           row_chroma_rd_data;
  logic                         row_chroma_wr_en;
  logic [ROW_CHROMA_AW-1:0]     row_chroma_wr_addr;
  chroma_word_t [3:0]           row_chroma_wr_data;
  logic                         edge_chroma_rd;
  logic                         edge_chroma_rd_r;
  chroma_word_t [3:0]           edge_chroma_rd_data;
  logic                         edge_chroma_wr;
  logic                         col_luma_rd_en;
  logic [COL_LUMA_AW-1:0]       col_luma_rd_addr;
  luma_word_t [3:0]             col_luma_rd_data;
  logic                         col_luma_wr_en;
  logic [COL_LUMA_AW-1:0]       col_luma_wr_addr;
  luma_word_t [3:0]             col_luma_wr_data;
  logic                         col_chroma_rd_en;
  logic [COL_CHROMA_AW-1:0]     col_chroma_rd_addr;
  chroma_word_t [3:0]           col_chroma_rd_data;
  logic                         col_chroma_wr_en;
  logic [COL_CHROMA_AW-1:0]     col_chroma_wr_addr;
  chroma_word_t [3:0]           col_chroma_wr_data;
  logic                         above_rd_en;
  logic [ABOVE_AW-1:0]          above_rd_addr;
  side_t                        above_rd_data;
  logic                         above_wr_en;
  logic [ABOVE_AW-1:0]          above_wr_addr;
  logic                         column_rd_en;
  logic [COLUMN_AW-1:0]         column_rd_addr;
  column_entry_t                column_rd_data;
  logic                         column_wr_en;
  logic [COLUMN_AW-1:0]         column_wr_addr;

  for (genvar row = 0; row < 4; row++) begin : g_lines
    nv_ram_1r1w #(
      .WIDTH(LUMA_WORD_W),
      .DEPTH(ROW_LUMA_DEPTH)
    ) u_row_luma (
      .i_clk(i_clk),
      .i_rd_en(row_luma_rd_en[row]),
      .i_rd_addr(row_luma_rd_addr),
      .o_rd_data(row_luma_rd_data[row]),
      .i_wr_en(row_luma_wr_en),
      .i_wr_addr(row_luma_wr_addr),
      .i_wr_data(row_luma_wr_data[row])
    );

    nv_ram_1r1w #(
      .WIDTH(CHROMA_WORD_W),
      .DEPTH(ROW_CHROMA_DEPTH)
    ) u_row_chroma (
      .i_clk(i_clk),
      .i_rd_en(row_chroma_rd_en),
      .i_rd_addr(row_chroma_rd_addr),
      .o_rd_data(row_chroma_rd_data[row]),
      .i_wr_en(row_chroma_wr_en),
      .i_wr_addr(row_chroma_wr_addr),
      .i_wr_data(row_chroma_wr_data[row])
    );

    nv_ram_1r1w #(
      .WIDTH(LUMA_WORD_W),
      .DEPTH(COL_LUMA_DEPTH)
    ) u_col_luma (
      .i_clk(i_clk),
      .i_rd_en(col_luma_rd_en),
      .i_rd_addr(col_luma_rd_addr),
      .o_rd_data(col_luma_rd_data[row]),
      .i_wr_en(col_luma_wr_en),
      .i_wr_addr(col_luma_wr_addr),
      .i_wr_data(col_luma_wr_data[row])
    );

    nv_ram_1r1w #(
      .WIDTH(CHROMA_WORD_W),
      .DEPTH(COL_CHROMA_DEPTH)
    ) u_col_chroma (
      .i_clk(i_clk),
      .i_rd_en(col_chroma_rd_en),
      .i_rd_addr(col_chroma_rd_addr),
      .o_rd_data(col_chroma_rd_data[row]),
      .i_wr_en(col_chroma_wr_en),
      .i_wr_addr(col_chroma_wr_addr),
      .i_wr_data(col_chroma_wr_data[row])
    );
  end

  nv_ram_1r1w #(
    .WIDTH($bits(side_t)),
    .DEPTH(ABOVE_DEPTH)
  ) u_above (
    .i_clk(i_clk),
    .i_rd_en(above_rd_en),
    .i_rd_addr(above_rd_addr),
    .o_rd_data(above_rd_data),
    .i_wr_en(above_wr_en),
    .i_wr_addr(above_wr_addr),
    .i_wr_data(i_above_wr_data)
  );

  nv_ram_1r1w #(
    .WIDTH($bits(column_entry_t)),
    .DEPTH(COLUMN_DEPTH)
  ) u_column (
    .i_clk(i_clk),
    .i_rd_en(column_rd_en),
    .i_rd_addr(column_rd_addr),
    .o_rd_data(column_rd_data),
    .i_wr_en(column_wr_en),
    .i_wr_addr(column_wr_addr),
    .i_wr_data(i_column_wr_data)
  );

  // the next CTB of the row lies in another tile and comes after this tile's later CTB rows, so a CTB at
  // a tile's right edge keeps its last chroma word of the bottom rows here, by CTB column; luma needs no
  // such word because its last 4 columns wait for the next CTB
  localparam int unsigned EDGE_DEPTH = MAX_PIC_WIDTH / 16;

  for (genvar row = 0; row < 4; row++) begin : g_edge
    nv_ram_1r1w #(
      .WIDTH(CHROMA_WORD_W),
      .DEPTH(EDGE_DEPTH)
    ) u_edge_chroma (
      .i_clk(i_clk),
      .i_rd_en(edge_chroma_rd),
      .i_rd_addr($clog2(EDGE_DEPTH)'(i_ctb_x)),
      .o_rd_data(edge_chroma_rd_data[row]),
      .i_wr_en(edge_chroma_wr),
      .i_wr_addr($clog2(EDGE_DEPTH)'(i_ctb_x)),
      .i_wr_data(row_chroma_wr_data[row])
    );
  end

  assign edge_chroma_rd = i_prefill_row_chroma && i_tile_right && i_step == 6'(i_chroma_groups);
  assign edge_chroma_wr = i_wb_row_chroma && i_tile_right && i_wb_step == 6'(i_chroma_groups);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_chroma_rd_r <= 1'b0;
    end else begin
      edge_chroma_rd_r <= edge_chroma_rd;
    end
  end

  // word addresses of the CTB's first column and row
  logic [CTB_X_W+3:0] x_word_base;
  logic [CTB_Y_W+3:0] y_word_base;

  assign x_word_base = (CTB_X_W + 4)'(i_x0 >> 2);
  assign y_word_base = (CTB_Y_W + 4)'(i_y0 >> 2);

  always_comb begin
    row_luma_rd_en     = {4{i_prefill_row_luma}};
    row_luma_rd_addr   = ROW_LUMA_AW'(x_word_base + (CTB_X_W + 4)'(i_step) - 1'b1);
    row_chroma_rd_en   = i_prefill_row_chroma && !edge_chroma_rd;
    row_chroma_rd_addr = ROW_CHROMA_AW'((x_word_base >> 1) + (CTB_X_W + 4)'(i_step) - 1'b1);
    col_luma_rd_en     = i_prefill_col_luma;
    col_luma_rd_addr   = COL_LUMA_AW'(y_word_base + (CTB_Y_W + 4)'(i_step));
    col_chroma_rd_en   = i_prefill_col_chroma;
    col_chroma_rd_addr = COL_CHROMA_AW'((y_word_base >> 1) + (CTB_Y_W + 4)'(i_step >> 1));
    above_rd_en        = i_above_rd_en;
    above_rd_addr      = ABOVE_AW'((x_word_base >> 1) + (CTB_X_W + 4)'(i_step));
    column_rd_en       = i_column_rd_en;
    column_rd_addr     = COLUMN_AW'((y_word_base >> 1) + (CTB_Y_W + 4)'(i_step));
  end

  // write-back of rows and columns (data from the banks one cycle after the read)
  always_comb begin
    row_luma_wr_en     = i_wb_row_luma;
    row_luma_wr_addr   = ROW_LUMA_AW'(x_word_base + (CTB_X_W + 4)'(i_wb_step) - 1'b1);
    col_luma_wr_en     = i_wb_col_luma;
    col_luma_wr_addr   = COL_LUMA_AW'(y_word_base + (CTB_Y_W + 4)'(i_wb_step));
    row_chroma_wr_en   = i_wb_row_chroma && !edge_chroma_wr;
    row_chroma_wr_addr = ROW_CHROMA_AW'((x_word_base >> 1) + (CTB_X_W + 4)'(i_wb_step) - 1'b1);
    col_chroma_wr_en   = i_wb_col_chroma;
    col_chroma_wr_addr = COL_CHROMA_AW'((y_word_base >> 1) + (CTB_Y_W + 4)'(i_wb_step >> 1));
    for (int row = 0; row < 4; row++) begin
      row_luma_wr_data[row]   = luma_pick(i_luma_rd_data, 3'(7'(i_size) + 7'(row)), 1'(5'(i_wb_step)));
      col_luma_wr_data[row]   = luma_pick(i_luma_rd_data, 3'(7'd4 + 7'({i_wb_step[3:0], 2'b00}) + 7'(row)),
                                          i_groups_odd);
      row_chroma_wr_data[row] = chroma_pick(i_chroma_rd_data, 2'(6'(i_size >> 1) + 6'(row)), 1'(4'(i_wb_step)));
      col_chroma_wr_data[row] = chroma_pick(i_chroma_rd_data, 2'(row), i_chroma_groups[0]);
    end
  end

  assign above_wr_en    = i_above_wr_en;
  assign above_wr_addr  = ABOVE_AW'((x_word_base >> 1) + (CTB_X_W + 4)'(i_above_wr_block));
  assign column_wr_en   = i_column_wr_en;
  assign column_wr_addr = COLUMN_AW'((y_word_base >> 1) + (CTB_Y_W + 4)'(i_column_wr_line));

  assign o_row_luma   = row_luma_rd_data;
  assign o_row_chroma = edge_chroma_rd_r ? edge_chroma_rd_data : row_chroma_rd_data;
  assign o_col_luma   = col_luma_rd_data;
  assign o_col_chroma = col_chroma_rd_data;
  assign o_above      = above_rd_data;
  assign o_column     = column_rd_data;

`ifndef SYNTHESIS
  property p_edge_word_alone;
    @(posedge i_clk) disable iff (!i_rst_n) !(edge_chroma_rd && edge_chroma_wr);
  endproperty
  assert property (p_edge_word_alone);

  property p_edge_at_tile_edge;
    @(posedge i_clk) disable iff (!i_rst_n) (edge_chroma_rd || edge_chroma_wr) |-> i_tile_right;
  endproperty
  assert property (p_edge_at_tile_edge);

  property p_prefill_or_write_back;
    @(posedge i_clk) disable iff (!i_rst_n)
      !((i_prefill_row_luma || i_prefill_row_chroma) && (i_wb_row_luma || i_wb_row_chroma));
  endproperty
  assert property (p_prefill_or_write_back);
`endif

endmodule
