module nv_sao_copy
  import nv_pkg::*;
  import nv_axi_pkg::*;
  import nv_sao_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // picture job
    input  job_t                 i_job,
    // byte commands: a segment's address is the tile of its first beat plus its phase in that beat
    input  logic                 i_cmd_valid,
    output logic                 o_cmd_ready,
    input  wr_cmd_t              i_cmd,
    // write port
    output logic                 o_wr_req_valid,
    input  logic                 i_wr_req_ready,
    output mem_wr_req_t          o_wr_req,
    output logic                 o_wr_data_valid,
    input  logic                 i_wr_data_ready,
    output mem_wr_data_t         o_wr_data,
    input  logic                 i_wr_rsp_valid,
    // acknowledged rows
    output logic         [Y_W:0] o_rows,
    output logic                 o_done
);

  localparam int unsigned ROWS = 8;
  // a segment of up to 160 bytes from any phase covers at most 6 beats
  localparam int unsigned COLUMNS = 6;
  localparam int unsigned BANK_WORDS = ROWS * COLUMNS;
  localparam int unsigned RAM_DEPTH = 2 * BANK_WORDS;
  localparam int unsigned RAM_AW = $clog2(RAM_DEPTH);
  localparam int unsigned DATA_DEPTH = 16;
  localparam int unsigned COUNT_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned ROWS_W = $clog2(ROWS + 1);
  localparam int unsigned COLUMN_W = $clog2(COLUMNS + 1);
  localparam int unsigned WINDOW_BYTES = 2 * BEAT_BYTES;
  localparam int unsigned WINDOW_W = $clog2(WINDOW_BYTES);
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned TILE_SHIFT = $clog2(ROWS * BEAT_BYTES);
  localparam int unsigned LENGTH_W = $bits(i_cmd.length);
  localparam int unsigned SPAN_W = LENGTH_W + 1;
  localparam int unsigned LEN_W = $clog2(MAX_BURST);
  localparam addr_t BEAT_MASK = addr_t'(BEAT_BYTES) - addr_t'(1);

  typedef struct packed {
    logic [BEAT_BYTES-1:0][7:0] data;
    logic [BEAT_BYTES-1:0]      strb;
  } beat_t;

  // rows of one tile row of a CTB area, held until the area moves on to the next tile row
  typedef struct packed {
    job_t                job;
    addr_t               addr;
    logic [ROW_W-1:0]    first_row;
    logic [ROWS_W-1:0]   rows;
    logic [COLUMN_W-1:0] columns;
  } band_t;

  function automatic logic [RAM_AW-1:0] word_addr(input logic bank, input logic [ROW_W-1:0] row,
                                                  input logic [COLUMN_W-1:0] column);
    return RAM_AW'(bank) * RAM_AW'(BANK_WORDS) + RAM_AW'(row) * RAM_AW'(COLUMNS) + RAM_AW'(column);
  endfunction

  // fill side
  logic                                 fill_bank_r;
  logic                                 band_open_r;
  band_t                                band_r;
  logic         [    LENGTH_W-1:0]      band_length_r;
  logic         [  BEAT_SHIFT-1:0]      band_phase_r;
  logic         [           Y_W:0]      last_y_r;
  logic                                 segment_open_r;
  logic                                 flush_r;
  logic         [WINDOW_BYTES-1:0][7:0] window_r;
  logic         [WINDOW_BYTES-1:0]      strobe_r;
  logic         [    WINDOW_W-1:0]      offset_r;
  logic         [      SPAN_W-1:0]      remaining_r;
  logic         [    COLUMN_W-1:0]      column_r;
  logic         [       ROW_W-1:0]      row_r;

  // emit side
  logic                                 emit_busy_r;
  logic                                 emit_bank_r;
  band_t                                emit_band_r;
  logic         [    COLUMN_W-1:0]      req_column_r;
  logic         [    COLUMN_W-1:0]      read_column_r;
  logic         [      ROWS_W-1:0]      read_row_r;
  logic                                 read_valid_r;
  logic                                 read_last_r;

  logic                                 take;
  logic                                 close;
  logic                                 segment_continues;
  logic                                 beat_full;
  logic                                 segment_last;
  logic         [WINDOW_BYTES-1:0][7:0] placed;
  logic         [WINDOW_BYTES-1:0]      placed_strobe;
  logic         [    COLUMN_W-1:0]      columns_nxt;

  logic                                 ram_wr_en;
  logic         [      RAM_AW-1:0]      ram_wr_addr;
  beat_t                                ram_wr_data;
  logic                                 ram_rd_en;
  beat_t                                ram_rd_data;

  logic                                 req_push;
  mem_wr_req_t                          req_in;
  logic                                 req_ready;
  logic                                 data_push;
  mem_wr_data_t                         data_in;
  logic         [     COUNT_W-1:0]      data_count;
  logic                                 mark_push;
  logic                                 mark_ready;

  // chunk placement
  always_comb begin
    placed        = window_r;
    placed_strobe = strobe_r;
    for (int k = 0; k < CHUNK_BYTES; k++) begin
      if (k < int'(i_cmd.bytes)) begin
        placed[offset_r+WINDOW_W'(k)]        = i_cmd.data[k];
        placed_strobe[offset_r+WINDOW_W'(k)] = 1'b1;
      end
    end
  end

  assign beat_full = int'(offset_r) + int'(i_cmd.bytes) >= BEAT_BYTES;
  assign segment_last = SPAN_W'(i_cmd.bytes) >= remaining_r;
  assign columns_nxt = COLUMN_W'((SPAN_W'(i_cmd.addr[BEAT_SHIFT-1:0]) + SPAN_W'(i_cmd.length)
                                  + SPAN_W'(BEAT_BYTES - 1)) >> BEAT_SHIFT);

  // band continuation
  assign segment_continues = band_open_r
                             && (i_cmd.addr & ~BEAT_MASK) == band_r.addr
                             && i_cmd.addr[BEAT_SHIFT-1:0] == band_phase_r
                             && i_cmd.length == band_length_r
                             && i_cmd.rows == last_y_r + 1'b1
                             && i_cmd.rows[ROW_W-1:0] != '0;

  always_comb begin
    take      = 1'b0;
    close     = 1'b0;
    mark_push = 1'b0;
    if (!flush_r && i_cmd_valid) begin
      case (i_cmd.kind)
        WR_SEGMENT: begin
          if (band_open_r && !segment_continues) begin
            close = !emit_busy_r;
          end else begin
            take = !segment_open_r;
          end
        end
        WR_DATA: take = segment_open_r;
        WR_MARK, WR_END: begin
          if (band_open_r) begin
            close = !emit_busy_r;
          end else begin
            take      = !emit_busy_r && mark_ready;
            mark_push = take;
          end
        end
        default: take = 1'b1;
      endcase
    end
  end

  // bank fill
  always_comb begin
    ram_wr_en        = 1'b0;
    ram_wr_addr      = word_addr(fill_bank_r, row_r, column_r);
    ram_wr_data.data = window_r[BEAT_BYTES-1:0];
    ram_wr_data.strb = strobe_r[BEAT_BYTES-1:0];
    if (flush_r) begin
      ram_wr_en = 1'b1;
    end else if (take && i_cmd.kind == WR_DATA && beat_full) begin
      ram_wr_en        = 1'b1;
      ram_wr_data.data = placed[BEAT_BYTES-1:0];
      ram_wr_data.strb = placed_strobe[BEAT_BYTES-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_bank_r    <= 1'b0;
      band_open_r    <= 1'b0;
      segment_open_r <= 1'b0;
      flush_r        <= 1'b0;
      strobe_r       <= '0;
    end else begin
      if (close) begin
        band_open_r <= 1'b0;
        fill_bank_r <= !fill_bank_r;
      end
      if (take && i_cmd.kind == WR_SEGMENT) begin
        band_open_r    <= 1'b1;
        segment_open_r <= 1'b1;
        strobe_r       <= '0;
      end
      if (take && i_cmd.kind == WR_DATA) begin
        strobe_r <= beat_full ? {BEAT_BYTES'(0), placed_strobe[WINDOW_BYTES-1:BEAT_BYTES]} : placed_strobe;
        if (segment_last) begin
          segment_open_r <= 1'b0;
          flush_r        <= beat_full ? placed_strobe[WINDOW_BYTES-1:BEAT_BYTES] != '0 : 1'b1;
        end
      end
      if (flush_r) begin
        flush_r  <= 1'b0;
        strobe_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && i_cmd.kind == WR_SEGMENT) begin
      offset_r    <= WINDOW_W'(i_cmd.addr[BEAT_SHIFT-1:0]);
      remaining_r <= SPAN_W'(i_cmd.length);
      column_r    <= '0;
      last_y_r    <= i_cmd.rows;
      if (segment_continues) begin
        row_r       <= ROW_W'(band_r.rows);
        band_r.rows <= band_r.rows + 1'b1;
      end else begin
        row_r            <= '0;
        band_r.job       <= i_job;
        band_r.addr      <= i_cmd.addr & ~BEAT_MASK;
        band_r.first_row <= i_cmd.rows[ROW_W-1:0];
        band_r.rows      <= ROWS_W'(1);
        band_r.columns   <= columns_nxt;
        band_length_r    <= i_cmd.length;
        band_phase_r     <= i_cmd.addr[BEAT_SHIFT-1:0];
      end
    end
    if (take && i_cmd.kind == WR_DATA) begin
      remaining_r <= remaining_r - SPAN_W'(i_cmd.bytes);
      if (beat_full) begin
        window_r <= {(8 * BEAT_BYTES)'(0), placed[WINDOW_BYTES-1:BEAT_BYTES]};
        offset_r <= WINDOW_W'(int'(offset_r) + int'(i_cmd.bytes) - BEAT_BYTES);
        column_r <= column_r + 1'b1;
      end else begin
        window_r <= placed;
        offset_r <= offset_r + 6'(i_cmd.bytes);
      end
    end
    if (flush_r) begin
      column_r <= column_r + 1'b1;
    end
  end

  nv_ram_1r1w #(
      .WIDTH($bits(beat_t)),
      .DEPTH(RAM_DEPTH)
  ) u_bands (
      .i_clk(i_clk),
      .i_rd_en(ram_rd_en),
      .i_rd_addr(word_addr(emit_bank_r, ROW_W'(read_row_r), read_column_r)),
      .o_rd_data(ram_rd_data),
      .i_wr_en(ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data)
  );

  // one burst per tile column
  logic emit_start;

  assign emit_start = close;
  assign req_push = emit_busy_r && req_column_r < emit_band_r.columns && req_ready;
  assign ram_rd_en  = emit_busy_r && read_column_r < req_column_r
                      && 32'(data_count) + 32'(read_valid_r) < DATA_DEPTH;

  always_comb begin
    req_in = '0;
    req_in.job = emit_band_r.job;
    req_in.addr = emit_band_r.addr + (addr_t'(req_column_r) << TILE_SHIFT)
                  + (addr_t'(emit_band_r.first_row) << BEAT_SHIFT);
    req_in.len = LEN_W'(emit_band_r.rows - 1'b1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_busy_r  <= 1'b0;
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= ram_rd_en;
      if (emit_start) begin
        emit_busy_r <= 1'b1;
      end else if (ram_rd_en && read_column_r + 1'b1 == emit_band_r.columns
                   && read_row_r + 1'b1 == emit_band_r.rows) begin
        emit_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit_start) begin
      emit_bank_r   <= fill_bank_r;
      emit_band_r   <= band_r;
      req_column_r  <= '0;
      read_column_r <= '0;
      read_row_r    <= '0;
    end else begin
      if (req_push) begin
        req_column_r <= req_column_r + 1'b1;
      end
      if (ram_rd_en) begin
        if (read_row_r + 1'b1 == emit_band_r.rows) begin
          read_row_r    <= '0;
          read_column_r <= read_column_r + 1'b1;
        end else begin
          read_row_r <= read_row_r + 1'b1;
        end
      end
    end
    read_last_r <= read_row_r + 1'b1 == emit_band_r.rows;
  end

  assign data_push    = read_valid_r;
  assign data_in.data = ram_rd_data.data;
  assign data_in.strb = ram_rd_data.strb;
  assign data_in.last = read_last_r;

  nv_sao_burst #(
      .DATA_DEPTH(DATA_DEPTH)
  ) u_burst (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req_valid(req_push),
      .o_req_ready(req_ready),
      .i_req(req_in),
      .i_data_valid(data_push),
      .o_data_ready(),
      .i_data(data_in),
      .o_data_count(data_count),
      .i_mark_valid(mark_push),
      .o_mark_ready(mark_ready),
      .i_mark_rows(i_cmd.rows),
      .i_mark_finish(i_cmd.kind == WR_END),
      .o_wr_req_valid(o_wr_req_valid),
      .i_wr_req_ready(i_wr_req_ready),
      .o_wr_req(o_wr_req),
      .o_wr_data_valid(o_wr_data_valid),
      .i_wr_data_ready(i_wr_data_ready),
      .o_wr_data(o_wr_data),
      .i_wr_rsp_valid(i_wr_rsp_valid),
      .o_rows(o_rows),
      .o_done(o_done)
  );

  assign o_cmd_ready = take;

`ifndef SYNTHESIS
  property p_band_columns;
    @(posedge i_clk) disable iff (!i_rst_n)
      (take && i_cmd.kind == WR_SEGMENT) |-> (i_cmd.length != '0 && 32'(columns_nxt) <= COLUMNS);
  endproperty
  assert property (p_band_columns);

  property p_band_rows;
    @(posedge i_clk) disable iff (!i_rst_n) band_open_r |-> 4'(band_r.first_row) + band_r.rows <= 4'(ROWS);
  endproperty
  assert property (p_band_rows);

  property p_close_free;
    @(posedge i_clk) disable iff (!i_rst_n) close |-> !emit_busy_r && !segment_open_r;
  endproperty
  assert property (p_close_free);
`endif

endmodule
