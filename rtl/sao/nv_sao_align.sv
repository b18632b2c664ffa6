module nv_sao_align
  import nv_pkg::*;
  import nv_sao_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    // 16 samples a bus beat in P010, else 32
    input  logic      i_p010,
    input  logic      i_valid,
    output logic      o_ready,
    input  out_beat_t i_beat,
    output logic      o_valid,
    input  logic      i_ready,
    output out_beat_t o_beat
);

  localparam int unsigned CARRY = 31;
  localparam int unsigned BUFFER = 40;
  localparam int unsigned ENTRIES = 128;
  localparam int unsigned CHROMA_BASE = 72;
  localparam int unsigned POS_W = X_W + 1;

  typedef struct packed {
    logic [POS_W-1:0]            start;
    sample_t [CARRY-1:0] sample;
  } entry_t;

  typedef enum logic [1:0] {
    A_IDLE,
    A_LOAD,
    A_ROW,
    A_FLUSH
  } state_e;

  state_e                     state_r;

  // carried tails
  logic    [ENTRIES-1:0]      carry_valid_r;
  logic    [ENTRIES-1:0][4:0] carry_count_r;
  logic                       ram_rd_en;
  logic                       ram_wr_en;
  logic    [        6:0]      ram_wr_addr;
  entry_t                     ram_wr_data;
  entry_t                     ram_rd_data;

  // area tracking
  logic                       area_open_r;
  logic                       area_chroma_r;
  logic    [      Y_W:0]      area_y_r;
  logic    [      Y_W:0]      last_y_r;

  // current row
  logic    [        6:0]      key_r;
  logic    [        7:0]      length_r;
  logic    [        7:0]      pass_r;
  logic    [        7:0]      received_r;
  logic    [        4:0]      carry_in_r;
  logic    [        4:0]      carry_out_r;
  logic    [  POS_W-1:0]      carry_start_r;
  logic    [  POS_W-1:0]      row_start_r;
  sample_t [  CARRY-1:0]      tail_r;
  sample_t [ BUFFER-1:0]      buffer_r;
  logic    [        5:0]      fill_r;

  // row header
  logic    [  POS_W-1:0]      position;
  logic    [        4:0]      spb_mask;
  logic                       new_area;
  logic    [      Y_W:0]      area_y;
  logic    [        6:0]      key;
  logic    [        4:0]      carry_in;
  logic    [  POS_W-1:0]      row_start;
  logic    [    POS_W:0]      row_end;
  logic                       crosses;
  logic    [        4:0]      carry_out;
  logic    [        7:0]      emitted;

  assign spb_mask = i_p010 ? 5'd15 : 5'd31;
  assign position = i_beat.chroma ? {i_beat.x, 1'b0} : POS_W'(i_beat.x);
  assign new_area = !area_open_r || i_beat.chroma != area_chroma_r || i_beat.y <= last_y_r;
  assign area_y = new_area ? i_beat.y : area_y_r;
  assign key = i_beat.chroma ? 7'(CHROMA_BASE) + 7'(i_beat.y - area_y) : 7'(i_beat.y - area_y);
  assign carry_in = carry_valid_r[key] ? carry_count_r[key] : 5'd0;
  assign row_start = position - POS_W'(carry_in);
  assign row_end = (POS_W + 1)'(position) + (POS_W + 1)'(i_beat.count);
  // the tail is held only when the row reaches into a later beat, so a held row always writes whole beats
  assign crosses = (row_end >> (i_p010 ? 4 : 5)) > (POS_W + 1)'(row_start >> (i_p010 ? 4 : 5));
  assign carry_out = i_beat.hold && crosses ? 5'(row_end) & spb_mask : 5'd0;
  assign emitted = 8'(carry_in) + i_beat.count - 8'(carry_out);

  // sample stream
  logic                 take_samples;
  logic    [       3:0] pass_count;
  logic                 row_last;
  logic                 emit;
  logic    [       3:0] emit_count;
  logic    [       5:0] fill_after;
  sample_t [BUFFER-1:0] buffer_nxt;
  sample_t [ CARRY-1:0] tail_nxt;

  always_comb begin
    logic [7:0] left;
    left       = pass_r > received_r ? pass_r - received_r : 8'd0;
    pass_count = left > 8'(i_beat.count) ? 4'(i_beat.count) : 4'(left);
  end

  assign row_last = 8'(received_r) + i_beat.count >= length_r;
  assign emit = (state_r == A_ROW && fill_r >= 6'd8) || (state_r == A_FLUSH && fill_r != '0);
  assign emit_count = fill_r >= 6'd8 ? 4'd8 : 4'(fill_r);
  assign fill_after = fill_r - (emit && i_ready ? 6'(emit_count) : 6'd0);
  assign take_samples = state_r == A_ROW && i_valid && fill_after + 6'(pass_count) <= 6'(BUFFER);

  always_comb begin
    buffer_nxt = buffer_r;
    if (emit && i_ready) begin
      for (int k = 0; k < BUFFER; k++) begin
        buffer_nxt[k] = k + int'(emit_count) < BUFFER ? buffer_r[k+int'(emit_count)] : '0;
      end
    end
    if (state_r == A_LOAD) begin
      for (int k = 0; k < CARRY; k++) begin
        buffer_nxt[k] = ram_rd_data.sample[k];
      end
    end
    if (take_samples) begin
      for (int k = 0; k < 8; k++) begin
        if (4'(k) < pass_count) begin
          buffer_nxt[fill_after+6'(k)] = i_beat.sample[k];
        end
      end
    end
  end

  always_comb begin
    tail_nxt = tail_r;
    for (int k = 0; k < 8; k++) begin
      logic [7:0] index;
      index = received_r + 8'(k) - pass_r;
      if (4'(k) >= pass_count && 8'(k) < i_beat.count && index < 8'(CARRY)) begin
        tail_nxt[index[4:0]] = i_beat.sample[k];
      end
    end
  end

  // output
  always_comb begin
    o_valid = 1'b0;
    o_ready = 1'b0;
    o_beat = i_beat;
    ram_rd_en = 1'b0;
    case (state_r)
      A_IDLE: begin
        if (i_valid && i_beat.kind == OUT_ROW) begin
          o_beat.x     = i_beat.chroma ? X_W'(row_start >> 1) : X_W'(row_start);
          o_beat.count = emitted;
          o_valid      = 1'b1;
          o_ready      = i_ready;
          ram_rd_en    = i_ready && carry_in != '0;
        end else begin
          o_valid = i_valid;
          o_ready = i_ready;
        end
      end
      A_ROW: begin
        o_ready = take_samples;
      end
      default: begin
      end
    endcase
    if (emit) begin
      o_valid       = 1'b1;
      o_beat        = '0;
      o_beat.kind   = OUT_SAMPLES;
      o_beat.chroma = area_chroma_r;
      o_beat.count  = 8'(emit_count);
      for (int k = 0; k < 8; k++) begin
        o_beat.sample[k] = 4'(k) < emit_count ? buffer_r[k] : '0;
      end
    end
  end

  assign ram_wr_en   = take_samples && row_last && carry_out_r != '0;
  assign ram_wr_addr = key_r;
  assign ram_wr_data = '{start: carry_start_r, sample : tail_nxt};

  nv_ram_1r1w #(
      .WIDTH($bits(entry_t)),
      .DEPTH(ENTRIES)
  ) u_carry (
      .i_clk(i_clk),
      .i_rd_en(ram_rd_en),
      .i_rd_addr(key),
      .o_rd_data(ram_rd_data),
      .i_wr_en(ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= A_IDLE;
      carry_valid_r <= '0;
      area_open_r   <= 1'b0;
      fill_r        <= '0;
    end else begin
      fill_r <= fill_after + (take_samples ? 6'(pass_count) : 6'd0)
                + (state_r == A_LOAD ? 6'(carry_in_r) : 6'd0);
      case (state_r)
        A_IDLE: begin
          if (i_valid && i_ready && i_beat.kind == OUT_ROW) begin
            area_open_r        <= 1'b1;
            carry_valid_r[key] <= 1'b0;
            state_r            <= carry_in != '0 ? A_LOAD : A_ROW;
          end else if (i_valid && i_ready && i_beat.kind == OUT_PIC_END) begin
            area_open_r <= 1'b0;
          end
        end
        A_LOAD:  state_r <= A_ROW;
        A_ROW: begin
          if (take_samples && row_last) begin
            state_r <= fill_after + 6'(pass_count) == '0 ? A_IDLE : A_FLUSH;
            if (carry_out_r != '0) begin
              carry_valid_r[key_r] <= 1'b1;
            end
          end
        end
        A_FLUSH: begin
          if (fill_after == '0) begin
            state_r <= A_IDLE;
          end
        end
        default: state_r <= A_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == A_IDLE && i_valid && i_ready && i_beat.kind == OUT_ROW) begin
      area_chroma_r      <= i_beat.chroma;
      area_y_r           <= area_y;
      last_y_r           <= i_beat.y;
      key_r              <= key;
      length_r           <= i_beat.count;
      pass_r             <= i_beat.count - 8'(carry_out);
      received_r         <= '0;
      carry_in_r         <= carry_in;
      carry_out_r        <= carry_out;
      carry_start_r      <= POS_W'(row_end - (POS_W + 1)'(carry_out));
      row_start_r        <= position;
      carry_count_r[key] <= carry_out;
    end
    if (take_samples) begin
      received_r <= received_r + i_beat.count;
      tail_r     <= tail_nxt;
    end
    buffer_r <= buffer_nxt;
  end

`ifndef SYNTHESIS
  // a carried tail ends where the next area's row starts, and none is left at the picture's end
  property p_carry_joins;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == A_LOAD) |-> (ram_rd_data.start + POS_W'(carry_in_r) == row_start_r);
  endproperty
  assert property (p_carry_joins);

  property p_no_carry_at_end;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == A_IDLE && i_valid && i_beat.kind == OUT_PIC_END) |-> carry_valid_r == '0;
  endproperty
  assert property (p_no_carry_at_end);

  property p_rows_in_area;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == A_IDLE && i_valid && i_beat.kind == OUT_ROW)
      |-> (i_beat.y - area_y) < (i_beat.chroma ? (Y_W + 1)'(ENTRIES - CHROMA_BASE) : (Y_W + 1)'(CHROMA_BASE));
  endproperty
  assert property (p_rows_in_area);

  property p_samples_in_rows;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == A_ROW && i_valid) |-> i_beat.kind == OUT_SAMPLES;
  endproperty
  assert property (p_samples_in_rows);
`endif

endmodule
