module nv_dbf_out
  import nv_pkg::*;
  import nv_dbf_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  // commands in stream order
  input  logic                  i_cmd_valid,
  output logic                  o_cmd_pop,
  input  cmd_t                  i_cmd,
  // the sets
  input  logic [1:0]            i_filtered,
  input  ctu_ctx_t [1:0]        i_ctx,
  input  logic [1:0][63:0]      i_keep,
  output logic                  o_free,
  output logic                  o_free_set,
  // working store of the set being written out
  output logic                  o_set,
  output logic [7:0]            o_luma_rd_en,
  output logic [7:0][7:0]       o_luma_rd_addr,
  input  luma_word_t [7:0]      i_luma_rd_data,
  output logic [7:0]            o_chroma_rd_en,
  output logic [7:0][5:0]       o_chroma_rd_addr,
  input  chroma_word_t [7:0]    i_chroma_rd_data,
  // picture store
  output logic                  o_pic_rd_en,
  output logic [PIC_STORE_AW-1:0] o_pic_rd_addr,
  input  logic [PARAM_W-1:0]    i_pic_rd_data,
  output logic                  o_pic_free,
  // dbk stream
  output logic                  o_dbk_valid,
  input  logic                  i_dbk_ready,
  output dbk_rec_t              o_dbk
);

  localparam int unsigned OUT_DEPTH = 4;

  typedef enum logic [2:0] {
    O_IDLE,
    O_PIC,
    O_HEAD,
    O_CTB,
    O_MASK,
    O_LUMA,
    O_CHROMA,
    O_END
  } state_e;

  state_e      state_r;
  state_e      state_nxt;
  logic        set_r;
  logic        pic_slot_r;
  logic [PARAM_IDX_W-1:0] pic_index_r;
  logic [6:0]  row_r;
  logic [6:0]  column_r;

  // region of the set being written, in working-store coordinates; the context is read in part
  /* verilator lint_off UNUSEDSIGNAL */
  ctu_ctx_t        ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [6:0]      size;
  logic [X_W-1:0]  x0;
  logic [Y_W-1:0]  y0;
  logic [6:0]      luma_row_start;
  logic [6:0]      luma_row_end;
  logic [6:0]      luma_col_start;
  logic [6:0]      luma_col_end;
  logic [6:0]      chroma_row_start;
  logic [6:0]      chroma_row_end;
  logic [6:0]      chroma_col_start;
  logic [6:0]      chroma_col_end;
  logic            first_col;
  logic            first_row;
  logic            last_col;
  logic            last_row;

  assign ctx              = i_ctx[set_r];
  assign size             = 7'd1 << ctx.pic.log2_ctb;
  assign x0               = X_W'(ctx.info.ctb_x) << ctx.pic.log2_ctb;
  assign y0               = Y_W'(ctx.info.ctb_y) << ctx.pic.log2_ctb;
  assign first_col        = ctx.info.ctb_x == '0;
  assign first_row        = ctx.info.ctb_y == '0;
  assign last_col         = ctx.info.ctb_x == ctx.pic.width_ctbs - 1'b1;
  assign last_row         = ctx.info.ctb_y == ctx.pic.height_ctbs - 1'b1;
  assign luma_row_start   = first_row ? 7'd4 : 7'd0;
  assign luma_row_end     = last_row ? 7'd4 + 7'(ctx.pic.height - y0) : size;
  assign luma_col_start   = first_col ? 7'd4 : 7'd0;
  assign luma_col_end     = last_col ? 7'd4 + 7'(ctx.pic.width - x0) : size;
  assign chroma_row_start = first_row ? 7'd4 : 7'd2;
  assign chroma_row_end   = last_row ? 7'd4 + 7'((ctx.pic.height - y0) >> 1) : (size >> 1) + 7'd2;
  assign chroma_col_start = first_col ? 7'd4 : 7'd2;
  assign chroma_col_end   = last_col ? 7'd4 + 7'((ctx.pic.width - x0) >> 1) : (size >> 1) + 7'd2;

  // output FIFO with room reserved for reads in flight
  logic                         out_push;
  dbk_rec_t                     out_rec;
  logic                         out_ready;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic                         read_pending_r;
  logic                         room;

  logic                         record_slot;

  assign room        = 32'(out_count) + 32'(read_pending_r) < OUT_DEPTH - 1;
  // a record waits for a cycle in which no sample read returns
  assign record_slot = room && !read_pending_r;

  // walking the region
  logic        sample_step;
  logic        pic_step;
  logic        pic_last;
  logic        luma_step;
  logic        chroma_step;
  logic [6:0]  luma_next_col;
  logic [6:0]  chroma_next_col;

  assign luma_step       = state_r == O_LUMA && room;
  assign chroma_step     = state_r == O_CHROMA && room;
  assign sample_step     = luma_step || chroma_step;
  assign pic_step        = state_r == O_PIC && room;
  assign pic_last        = int'(pic_index_r) == PIC_PARAM_BEATS - 1;
  assign luma_next_col   = column_r + 7'd8;
  assign chroma_next_col = column_r + 7'd4;

  always_comb begin
    state_nxt = state_r;
    o_cmd_pop = 1'b0;
    o_free    = 1'b0;
    case (state_r)
      O_IDLE: begin
        if (i_cmd_valid && record_slot) begin
          if (i_cmd.kind == CMD_CTU) begin
            if (i_filtered[i_cmd.set]) begin
              o_cmd_pop = 1'b1;
              state_nxt = O_HEAD;
            end
          end else if (i_cmd.kind == CMD_PIC) begin
            o_cmd_pop = 1'b1;
            state_nxt = O_PIC;
          end else begin
            o_cmd_pop = 1'b1;
          end
        end
      end
      O_PIC: if (pic_step && pic_last) state_nxt = O_IDLE;
      O_HEAD: if (record_slot) state_nxt = O_CTB;
      O_CTB:  if (record_slot) state_nxt = O_MASK;
      O_MASK: if (record_slot) state_nxt = luma_row_start < luma_row_end ? O_LUMA : O_CHROMA;
      O_LUMA: begin
        if (luma_step && luma_next_col >= luma_col_end && row_r + 7'd1 >= luma_row_end) begin
          state_nxt = O_CHROMA;
        end
      end
      O_CHROMA: begin
        if (chroma_step && chroma_next_col >= chroma_col_end && row_r + 7'd1 >= chroma_row_end) begin
          state_nxt = O_END;
        end
      end
      O_END: begin
        if (record_slot) begin
          o_free    = 1'b1;
          state_nxt = O_IDLE;
        end
      end
      default: state_nxt = O_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= O_IDLE;
      set_r       <= 1'b0;
      pic_slot_r  <= 1'b0;
      pic_index_r <= '0;
      row_r       <= '0;
      column_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (o_cmd_pop && i_cmd.kind == CMD_CTU) begin
        set_r <= i_cmd.set;
      end
      if (o_cmd_pop && i_cmd.kind == CMD_PIC) begin
        pic_slot_r  <= i_cmd.set;
        pic_index_r <= '0;
      end else if (pic_step) begin
        pic_index_r <= pic_index_r + 1'b1;
      end
      if (state_r == O_MASK && record_slot) begin
        row_r    <= luma_row_start;
        column_r <= luma_col_start;
      end else if (luma_step) begin
        if (luma_next_col >= luma_col_end) begin
          column_r <= luma_col_start;
          row_r    <= row_r + 7'd1;
          if (row_r + 7'd1 >= luma_row_end) begin
            row_r    <= chroma_row_start;
            column_r <= chroma_col_start;
          end
        end else begin
          column_r <= luma_next_col;
        end
      end else if (chroma_step) begin
        if (chroma_next_col >= chroma_col_end) begin
          column_r <= chroma_col_start;
          row_r    <= row_r + 7'd1;
        end else begin
          column_r <= chroma_next_col;
        end
      end
    end
  end

  // a region without luma rows (never in a picture of 8 rows or more) goes straight to chroma
  always_comb begin
    o_luma_rd_en     = '0;
    o_luma_rd_addr   = '0;
    o_chroma_rd_en   = '0;
    o_chroma_rd_addr = '0;
    for (int half = 0; half < 2; half++) begin
      if (luma_step) begin
        o_luma_rd_en[luma_bank(row_r[2:0], column_r[2] ^ 1'(half))]   = 1'b1;
        o_luma_rd_addr[luma_bank(row_r[2:0], column_r[2] ^ 1'(half))] = luma_addr(row_r, 5'(column_r >> 2) + 5'(half));
      end
      if (chroma_step) begin
        o_chroma_rd_en[chroma_bank(row_r[1:0], column_r[2] ^ 1'(half))]   = 1'b1;
        o_chroma_rd_addr[chroma_bank(row_r[1:0], column_r[2] ^ 1'(half))] =
          chroma_addr(6'(row_r), 4'(column_r >> 2) + 4'(half));
      end
    end
  end

  // read stage
  logic        rd_luma_r;
  logic [6:0]  rd_row_r;
  logic [6:0]  rd_column_r;
  logic [6:0]  rd_end_r;
  logic [X_W-1:0] rd_x0_r;
  logic [Y_W-1:0] rd_y0_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
    end else begin
      read_pending_r <= sample_step || pic_step;
    end
  end

  // a picture beat is read from the store like a sample beat, and the slot is free once its last read is made
  assign o_pic_rd_en   = pic_step;
  assign o_pic_rd_addr = pic_store_addr(pic_slot_r, PIC_STORE_AW'(pic_index_r));
  assign o_pic_free    = pic_step && pic_last;

  logic                   rd_pic_r;
  logic [PARAM_IDX_W-1:0] rd_index_r;

  always_ff @(posedge i_clk) begin
    rd_pic_r    <= pic_step;
    rd_index_r  <= pic_index_r;
    rd_luma_r   <= luma_step;
    rd_row_r    <= row_r;
    rd_column_r <= column_r;
    rd_end_r    <= luma_step ? luma_col_end : chroma_col_end;
    rd_x0_r     <= x0;
    rd_y0_r     <= y0;
  end

  dbk_samples_t samples;
  dbk_ctb_t     ctb;
  dbk_mask_t    mask;

  always_comb begin
    luma_word_t   luma_low;
    luma_word_t   luma_high;
    chroma_word_t chroma_low;
    chroma_word_t chroma_high;
    logic [6:0]   remaining;
    int           position;
    sample_t [7:0] chroma_cb;
    sample_t [7:0] chroma_cr;
    luma_low    = i_luma_rd_data[luma_bank(rd_row_r[2:0], rd_column_r[2])];
    luma_high   = i_luma_rd_data[luma_bank(rd_row_r[2:0], !rd_column_r[2])];
    chroma_low  = i_chroma_rd_data[chroma_bank(rd_row_r[1:0], rd_column_r[2])];
    chroma_high = i_chroma_rd_data[chroma_bank(rd_row_r[1:0], !rd_column_r[2])];
    position    = 0;
    chroma_cb   = {chroma_high[4 * SAMPLE_W - 1:0], chroma_low[4 * SAMPLE_W - 1:0]};
    chroma_cr   = {chroma_high[8 * SAMPLE_W - 1:4 * SAMPLE_W], chroma_low[8 * SAMPLE_W - 1:4 * SAMPLE_W]};
    remaining   = rd_end_r - rd_column_r;
    samples     = '0;
    if (rd_luma_r) begin
      samples.chroma = 1'b0;
      samples.x      = X_W'(rd_x0_r + X_W'(rd_column_r) - X_W'(4));
      samples.y      = Y_W'(rd_y0_r + Y_W'(rd_row_r) - Y_W'(4));
      samples.count  = remaining > 7'd8 ? 4'd8 : 4'(remaining);
      for (int index = 0; index < 4; index++) begin
        samples.sample[index]     = luma_low[SAMPLE_W * index +: SAMPLE_W];
        samples.sample[index + 4] = luma_high[SAMPLE_W * index +: SAMPLE_W];
      end
    end else begin
      // chroma columns start at an even working column, so a beat begins at sample 0 or 2 of its word
      samples.chroma = 1'b1;
      samples.x      = X_W'((rd_x0_r >> 1) + X_W'(rd_column_r) - X_W'(4));
      samples.y      = Y_W'((rd_y0_r >> 1) + Y_W'(rd_row_r) - Y_W'(4));
      samples.count  = remaining > 7'd4 ? 4'd8 : 4'({remaining[2:0], 1'b0});
      for (int pair = 0; pair < 4; pair++) begin
        position = int'(rd_column_r[1:0]) + pair;
        samples.sample[2 * pair]     = chroma_cb[position];
        samples.sample[2 * pair + 1] = chroma_cr[position];
      end
    end
  end

  assign ctb.concealed        = ctx.info.concealed;
  // a concealed CTB belongs to no slice and closes its boundaries to SAO as a slice with the flag 0 would
  assign ctb.lf_across_slices = ctx.slice.loop_filter_across_slices && !ctx.info.concealed;
  assign ctb.tile_idx         = ctx.info.tile_idx;
  assign ctb.slice_addr_rs    = ctx.info.slice_addr_rs;
  assign ctb.sao              = ctx.info.concealed ? '0 : ctx.sao;
  assign mask.keep            = i_keep[set_r];

  param_beat_t pic_beat;

  always_comb begin
    pic_beat       = '0;
    pic_beat.index = rd_index_r;
    pic_beat.word  = i_pic_rd_data;
  end

  always_comb begin
    out_push = 1'b0;
    out_rec  = '0;
    if (read_pending_r && rd_pic_r) begin
      out_push        = 1'b1;
      out_rec.kind    = K_PIC;
      out_rec.payload = DBK_PAYLOAD_W'(pic_beat);
    end else if (read_pending_r) begin
      out_push          = 1'b1;
      out_rec.kind      = K_DATA;
      out_rec.beat_kind = DBK_SAMPLES;
      out_rec.payload   = DBK_PAYLOAD_W'(samples);
    end else begin
      case (state_r)
        O_IDLE: begin
          if (o_cmd_pop && i_cmd.kind == CMD_PIC_END) begin
            out_push        = 1'b1;
            out_rec.kind    = K_PIC_END;
            out_rec.payload = DBK_PAYLOAD_W'(i_cmd.beat);
          end
        end
        O_HEAD: begin
          out_push        = record_slot;
          out_rec.kind    = K_CTU;
          out_rec.payload = DBK_PAYLOAD_W'(ctx.info);
        end
        O_CTB: begin
          out_push          = record_slot;
          out_rec.kind      = K_DATA;
          out_rec.beat_kind = DBK_CTB;
          out_rec.payload   = DBK_PAYLOAD_W'(ctb);
        end
        O_MASK: begin
          out_push          = record_slot;
          out_rec.kind      = K_DATA;
          out_rec.beat_kind = DBK_MASK;
          out_rec.payload   = DBK_PAYLOAD_W'(mask);
        end
        O_END: begin
          out_push     = record_slot;
          out_rec.kind = K_CTU_END;
        end
        default: begin
        end
      endcase
    end
  end

  nv_fifo #(
    .WIDTH($bits(dbk_rec_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(out_push),
    .o_push_ready(out_ready),
    .i_push_data(out_rec),
    .o_pop_valid(o_dbk_valid),
    .i_pop_ready(i_dbk_ready),
    .o_pop_data(o_dbk),
    .o_count(out_count)
  );

  assign o_free_set = set_r;
  assign o_set      = set_r;

`ifndef SYNTHESIS
  property p_out_never_full;
    @(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_ready;
  endproperty
  assert property (p_out_never_full);

`endif

endmodule
