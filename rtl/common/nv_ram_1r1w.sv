module nv_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     i_clk,
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

`ifdef NV_ASAP7_MACROS
  localparam bit USE_MACRO = WIDTH * DEPTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // register-file table: fakeregfile depth and width of each kind
  // fakeregfile_128x64 is left out: its M4 supply straps end 24 nm from its edge pins, and the router leaves
  // spacing faults on every pin that it reaches, so a 128-word array takes two fakeregfile_64x64 instead.
  localparam int unsigned NUM_KINDS = 2;

  function automatic int unsigned kind_depth(input int unsigned kind);
    case (kind)
      0:       return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned kind_width(input int unsigned kind);
    case (kind)
      0:       return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned best_kind();
    longint unsigned best_bits;
    longint unsigned best_count;
    int unsigned     best;
    best_bits  = '1;
    best_count = '1;
    best       = 0;
    for (int unsigned k = 0; k < NUM_KINDS; k++) begin
      longint unsigned rows;
      longint unsigned cols;
      longint unsigned bits;
      longint unsigned depth;
      longint unsigned width;
      depth = 64'(kind_depth(k));
      width = 64'(kind_width(k));
      rows  = (64'(DEPTH) + depth - 1) / depth;
      cols  = (64'(WIDTH) + width - 1) / width;
      bits  = rows * cols * depth * width;
      if (bits < best_bits || (bits == best_bits && rows * cols < best_count)) begin
        best_bits  = bits;
        best_count = rows * cols;
        best       = k;
      end
    end
    return best;
  endfunction

  generate
    if (!USE_MACRO) begin : g_model
      logic [WIDTH-1:0] mem_r[DEPTH];
      logic [WIDTH-1:0] rd_data_r;

      always_ff @(posedge i_clk) begin
        if (i_wr_en) begin
          mem_r[i_wr_addr] <= i_wr_data;
        end
        if (i_rd_en) begin
          rd_data_r <= mem_r[i_rd_addr];
        end
      end

      assign o_rd_data = rd_data_r;
    end else begin : g_macro
      localparam int unsigned KIND = best_kind();
      localparam int unsigned M_DEPTH = kind_depth(KIND);
      localparam int unsigned M_WIDTH = kind_width(KIND);
      localparam int unsigned M_ADDR_W = $clog2(M_DEPTH);
      localparam int unsigned ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
      localparam int unsigned COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
      localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

      logic [COLS*M_WIDTH-1:0] wdata_wide;
      logic [COLS*M_WIDTH-1:0] rdata_rows    [ROWS];
      logic [    M_ADDR_W-1:0] rd_macro_addr;
      logic [    M_ADDR_W-1:0] wr_macro_addr;
      logic [       ROW_W-1:0] rd_row;
      logic [       ROW_W-1:0] wr_row;
      logic [       ROW_W-1:0] read_row_r;

      assign wdata_wide = (COLS * M_WIDTH)'(i_wr_data);

      if (ADDR_W > M_ADDR_W) begin : g_rows
        assign rd_macro_addr = i_rd_addr[M_ADDR_W-1:0];
        assign wr_macro_addr = i_wr_addr[M_ADDR_W-1:0];
        assign rd_row        = ROW_W'(i_rd_addr[ADDR_W-1:M_ADDR_W]);
        assign wr_row        = ROW_W'(i_wr_addr[ADDR_W-1:M_ADDR_W]);
      end else begin : g_one_row
        assign rd_macro_addr = M_ADDR_W'(i_rd_addr);
        assign wr_macro_addr = M_ADDR_W'(i_wr_addr);
        assign rd_row        = '0;
        assign wr_row        = '0;
      end

      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          read_row_r <= rd_row;
        end
      end

      assign o_rd_data = WIDTH'(rdata_rows[read_row_r]);

      // no write mask in use: whole words are written
      for (genvar r = 0; r < ROWS; r++) begin : g_row
        logic ren;
        logic wen;
        assign ren = i_rd_en && rd_row == ROW_W'(r);
        assign wen = i_wr_en && wr_row == ROW_W'(r);
        for (genvar c = 0; c < COLS; c++) begin : g_col
          if (KIND == 0) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk(i_clk),
                .wclk(i_clk),
                .ren_in(ren),
                .wen_in(wen),
                .raddr_in(rd_macro_addr),
                .waddr_in(wr_macro_addr),
                .wdata_in(wdata_wide[c*M_WIDTH+:M_WIDTH]),
                .wmask_in('1),
                .rdata_out(rdata_rows[r][c*M_WIDTH+:M_WIDTH])
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk(i_clk),
                .wclk(i_clk),
                .ren_in(ren),
                .wen_in(wen),
                .raddr_in(rd_macro_addr),
                .waddr_in(wr_macro_addr),
                .wdata_in(wdata_wide[c*M_WIDTH+:M_WIDTH]),
                .wmask_in('1),
                .rdata_out(rdata_rows[r][c*M_WIDTH+:M_WIDTH])
            );
          end
        end
      end
    end
  endgenerate

`ifndef SYNTHESIS
  // the macros leave a read of the word being written undefined, so no unit may do it
  property p_no_read_during_write;
    @(posedge i_clk) (i_rd_en && i_wr_en) |-> (i_rd_addr != i_wr_addr);
  endproperty
  assert property (p_no_read_during_write);
`endif

endmodule
