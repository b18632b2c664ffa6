module nv_dbf
  import nv_pkg::*;
  import nv_dbf_pkg::*;
#(
  parameter int unsigned NUM_STREAMS = 16,
  parameter int unsigned MAX_PIC_WIDTH = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176,
  parameter int unsigned MAX_BIT_DEPTH = 10
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_recon_valid,
  output logic o_recon_ready,
  input  nv_pkg::recon_rec_t i_recon,
  input  logic i_lf_valid,
  output logic o_lf_ready,
  input  nv_pkg::lf_rec_t i_lf,
  input  logic i_motion_edge_valid,
  output logic o_motion_edge_ready,
  input  nv_pkg::edge_rec_t i_motion_edge,
  output logic o_dbk_valid,
  input  logic i_dbk_ready,
  output nv_pkg::dbk_rec_t o_dbk,
  output logic o_err_valid,
  output nv_pkg::err_event_t o_err
);

  localparam int unsigned RECON_DEPTH = 8;
  localparam int unsigned LF_DEPTH    = 16;
  localparam int unsigned EDGE_DEPTH  = 8;
  localparam int unsigned CMD_DEPTH   = 8;

  // input FIFOs

  logic        recon_valid;
  logic        recon_pop;
  recon_rec_t  recon;
  logic        lf_valid;
  logic        lf_pop;
  lf_rec_t     lf;
  logic        edge_valid;
  logic        edge_pop;
  edge_rec_t   motion_edge;

  nv_fifo #(
    .WIDTH($bits(recon_rec_t)),
    .DEPTH(RECON_DEPTH)
  ) u_recon_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(i_recon_valid),
    .o_push_ready(o_recon_ready),
    .i_push_data(i_recon),
    .o_pop_valid(recon_valid),
    .i_pop_ready(recon_pop),
    .o_pop_data(recon),
    .o_count()
  );

  nv_fifo #(
    .WIDTH($bits(lf_rec_t)),
    .DEPTH(LF_DEPTH)
  ) u_lf_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(i_lf_valid),
    .o_push_ready(o_lf_ready),
    .i_push_data(i_lf),
    .o_pop_valid(lf_valid),
    .i_pop_ready(lf_pop),
    .o_pop_data(lf),
    .o_count()
  );

  nv_fifo #(
    .WIDTH($bits(edge_rec_t)),
    .DEPTH(EDGE_DEPTH)
  ) u_edge_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(i_motion_edge_valid),
    .o_push_ready(o_motion_edge_ready),
    .i_push_data(i_motion_edge),
    .o_pop_valid(edge_valid),
    .i_pop_ready(edge_pop),
    .o_pop_data(motion_edge),
    .o_count()
  );

  // set tracking: a CTU takes a set at collection and gives it back after write-out

  logic [1:0]      free_r;
  logic [1:0]      collected_r;
  logic [1:0]      loaded_r;
  logic [1:0]      filtered_r;
  logic            engine_set_r;
  logic            load_set_r;

  logic            collect_start;
  logic            collect_done;
  logic            collect_abort;
  logic            collect_set;
  map_t [1:0]      map;
  ctu_ctx_t [1:0]  ctx;
  logic            cmd_push;
  logic            cmd_push_ready;
  cmd_t            cmd_in;
  logic            cmd_valid;
  logic            cmd_pop;
  cmd_t            cmd;
  logic            engine_start;
  logic            engine_busy;
  logic            engine_done;
  logic            out_free;
  logic            out_free_set;
  logic            load_done;
  logic                    pic_wr_en;
  logic [PIC_STORE_AW-1:0] pic_wr_addr;
  logic [PARAM_W-1:0]      pic_wr_data;
  logic                    pic_rd_en;
  logic [PIC_STORE_AW-1:0] pic_rd_addr;
  logic [PARAM_W-1:0]      pic_rd_data;
  logic                    pic_free;

  nv_dbf_collect u_collect (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_lf_valid(lf_valid),
    .o_lf_pop(lf_pop),
    .i_lf(lf),
    .i_edge_valid(edge_valid),
    .o_edge_pop(edge_pop),
    .i_edge(motion_edge),
    .i_set_free(free_r),
    .o_start(collect_start),
    .o_collected(collect_done),
    .o_abort(collect_abort),
    .o_set(collect_set),
    .o_map(map),
    .o_ctx(ctx),
    .o_cmd_valid(cmd_push),
    .i_cmd_ready(cmd_push_ready),
    .o_cmd(cmd_in),
    .o_pic_wr_en(pic_wr_en),
    .o_pic_wr_addr(pic_wr_addr),
    .o_pic_wr_data(pic_wr_data),
    .i_pic_free(pic_free)
  );

  nv_ram_1r1w #(
    .WIDTH(PARAM_W),
    .DEPTH(PIC_STORE_DEPTH)
  ) u_pic_store (
    .i_clk(i_clk),
    .i_rd_en(pic_rd_en),
    .i_rd_addr(pic_rd_addr),
    .o_rd_data(pic_rd_data),
    .i_wr_en(pic_wr_en),
    .i_wr_addr(pic_wr_addr),
    .i_wr_data(pic_wr_data)
  );

  nv_fifo #(
    .WIDTH($bits(cmd_t)),
    .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(cmd_push),
    .o_push_ready(cmd_push_ready),
    .i_push_data(cmd_in),
    .o_pop_valid(cmd_valid),
    .i_pop_ready(cmd_pop),
    .o_pop_data(cmd),
    .o_count()
  );

  assign engine_start = !engine_busy && collected_r[engine_set_r] && loaded_r[engine_set_r]
                        && !filtered_r[engine_set_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r       <= 2'b11;
      collected_r  <= 2'b00;
      loaded_r     <= 2'b00;
      filtered_r   <= 2'b00;
      engine_set_r <= 1'b0;
    end else begin
      if (collect_start) begin
        free_r[collect_set] <= 1'b0;
      end
      if (collect_abort) begin
        free_r[collect_set] <= 1'b1;
      end
      if (collect_done) begin
        collected_r[collect_set] <= 1'b1;
      end
      if (load_done) begin
        loaded_r[load_set_r] <= 1'b1;
      end
      if (engine_done) begin
        filtered_r[engine_set_r] <= 1'b1;
        engine_set_r             <= !engine_set_r;
      end
      if (out_free) begin
        free_r[out_free_set]      <= 1'b1;
        collected_r[out_free_set] <= 1'b0;
        loaded_r[out_free_set]    <= 1'b0;
        filtered_r[out_free_set]  <= 1'b0;
      end
    end
  end

  // loader: the recon stream into the CTB area of the working store

  typedef enum logic [1:0] {
    L_IDLE,
    L_LUMA,
    L_CHROMA,
    L_END
  } load_state_e;

  load_state_e  load_state_r;
  logic [6:0]   load_row_r;
  logic [3:0]   load_beat_r;
  logic [6:0]   load_size;
  logic [3:0]   load_beats;
  logic         load_write;
  sample_t [7:0] load_samples;

  assign load_size    = 7'd1 << ctx[load_set_r].pic.log2_ctb;
  assign load_beats   = 4'(load_size >> 3);
  assign load_samples = recon.payload[SAMPLES_W-1:0];

  always_comb begin
    recon_pop  = 1'b0;
    load_write = 1'b0;
    load_done  = 1'b0;
    case (load_state_r)
      L_IDLE: begin
        if (recon_valid) begin
          if (recon.kind == K_CTU) begin
            recon_pop = collected_r[load_set_r] && !loaded_r[load_set_r];
          end else begin
            recon_pop = 1'b1;
          end
        end
      end
      L_LUMA, L_CHROMA: begin
        recon_pop  = recon_valid;
        load_write = recon_valid;
      end
      L_END: begin
        recon_pop = recon_valid;
        load_done = recon_valid;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_state_r <= L_IDLE;
      load_row_r   <= '0;
      load_beat_r  <= '0;
      load_set_r   <= 1'b0;
    end else begin
      case (load_state_r)
        L_IDLE: begin
          if (recon_pop && recon.kind == K_CTU) begin
            load_state_r <= L_LUMA;
            load_row_r   <= '0;
            load_beat_r  <= '0;
          end
        end
        L_LUMA: begin
          if (load_write) begin
            if (load_beat_r == load_beats - 4'd1) begin
              load_beat_r <= '0;
              if (load_row_r == load_size - 7'd1) begin
                load_row_r   <= '0;
                load_state_r <= L_CHROMA;
              end else begin
                load_row_r <= load_row_r + 7'd1;
              end
            end else begin
              load_beat_r <= load_beat_r + 4'd1;
            end
          end
        end
        L_CHROMA: begin
          if (load_write) begin
            if (load_beat_r == load_beats - 4'd1) begin
              load_beat_r <= '0;
              if (load_row_r == (load_size >> 1) - 7'd1) begin
                load_state_r <= L_END;
              end else begin
                load_row_r <= load_row_r + 7'd1;
              end
            end else begin
              load_beat_r <= load_beat_r + 4'd1;
            end
          end
        end
        L_END: begin
          if (load_done) begin
            load_state_r <= L_IDLE;
            load_set_r   <= !load_set_r;
          end
        end
        default: load_state_r <= L_IDLE;
      endcase
    end
  end

  // working store: two sets of eight luma and eight chroma banks

  logic [7:0]          engine_luma_rd_en;
  logic [7:0][7:0]     engine_luma_rd_addr;
  logic [7:0]          engine_luma_wr_en;
  logic [7:0][7:0]     engine_luma_wr_addr;
  luma_word_t [7:0]    engine_luma_wr_data;
  logic [7:0]          engine_chroma_rd_en;
  logic [7:0][5:0]     engine_chroma_rd_addr;
  logic [7:0]          engine_chroma_wr_en;
  logic [7:0][5:0]     engine_chroma_wr_addr;
  chroma_word_t [7:0]  engine_chroma_wr_data;
  logic                out_set;
  logic [7:0]          out_luma_rd_en;
  logic [7:0][7:0]     out_luma_rd_addr;
  logic [7:0]          out_chroma_rd_en;
  logic [7:0][5:0]     out_chroma_rd_addr;
  luma_word_t [1:0][7:0]   luma_rd_data;
  chroma_word_t [1:0][7:0] chroma_rd_data;

  // loader writes: two luma words or one chroma word a beat
  logic [7:0]          load_luma_wr_en;
  logic [7:0][7:0]     load_luma_wr_addr;
  luma_word_t [7:0]    load_luma_wr_data;
  logic [7:0]          load_chroma_wr_en;
  logic [7:0][5:0]     load_chroma_wr_addr;
  chroma_word_t [7:0]  load_chroma_wr_data;

  always_comb begin
    logic [6:0] row;
    logic [4:0] word;
    logic [5:0] chroma_row;
    logic [3:0] chroma_word;
    load_luma_wr_en     = '0;
    load_luma_wr_addr   = '0;
    load_luma_wr_data   = '0;
    load_chroma_wr_en   = '0;
    load_chroma_wr_addr = '0;
    load_chroma_wr_data = '0;
    row                 = 7'd4 + load_row_r;
    chroma_row          = 6'd4 + 6'(load_row_r);
    chroma_word         = 4'd1 + load_beat_r;
    word                = '0;
    if (load_write && load_state_r == L_LUMA) begin
      for (int half = 0; half < 2; half++) begin
        word = 5'd1 + 5'({load_beat_r, 1'b0}) + 5'(half);
        load_luma_wr_en[luma_bank(row[2:0], word[0])]   = 1'b1;
        load_luma_wr_addr[luma_bank(row[2:0], word[0])] = luma_addr(row, word);
        load_luma_wr_data[luma_bank(row[2:0], word[0])] = load_samples[4 * half +: 4];
      end
    end
    if (load_write && load_state_r == L_CHROMA) begin
      // the beat holds Cb, Cr pairs; a chroma word holds four Cb then four Cr samples
      load_chroma_wr_en[chroma_bank(chroma_row[1:0], chroma_word[0])]   = 1'b1;
      load_chroma_wr_addr[chroma_bank(chroma_row[1:0], chroma_word[0])] = chroma_addr(chroma_row, chroma_word);
      for (int pair = 0; pair < 4; pair++) begin
        load_chroma_wr_data[chroma_bank(chroma_row[1:0], chroma_word[0])][SAMPLE_W * pair +: SAMPLE_W] =
          load_samples[2 * pair];
        load_chroma_wr_data[chroma_bank(chroma_row[1:0], chroma_word[0])][4 * SAMPLE_W + SAMPLE_W * pair +: SAMPLE_W] =
          load_samples[2 * pair + 1];
      end
    end
  end

  for (genvar set = 0; set < 2; set++) begin : g_set
    logic engine_owns;
    assign engine_owns = engine_busy && engine_set_r == 1'(set);

    for (genvar bank = 0; bank < 8; bank++) begin : g_bank
      nv_ram_1r1w #(
        .WIDTH(LUMA_WORD_W),
        .DEPTH(LUMA_BANK_DEPTH)
      ) u_luma (
        .i_clk(i_clk),
        .i_rd_en(engine_owns ? engine_luma_rd_en[bank] : (out_set == 1'(set) && out_luma_rd_en[bank])),
        .i_rd_addr(engine_owns ? engine_luma_rd_addr[bank] : out_luma_rd_addr[bank]),
        .o_rd_data(luma_rd_data[set][bank]),
        .i_wr_en(engine_owns ? engine_luma_wr_en[bank] : (load_set_r == 1'(set) && load_luma_wr_en[bank])),
        .i_wr_addr(engine_owns ? engine_luma_wr_addr[bank] : load_luma_wr_addr[bank]),
        .i_wr_data(engine_owns ? engine_luma_wr_data[bank] : load_luma_wr_data[bank])
      );

      nv_ram_1r1w #(
        .WIDTH(CHROMA_WORD_W),
        .DEPTH(CHROMA_BANK_DEPTH)
      ) u_chroma (
        .i_clk(i_clk),
        .i_rd_en(engine_owns ? engine_chroma_rd_en[bank] : (out_set == 1'(set) && out_chroma_rd_en[bank])),
        .i_rd_addr(engine_owns ? engine_chroma_rd_addr[bank] : out_chroma_rd_addr[bank]),
        .o_rd_data(chroma_rd_data[set][bank]),
        .i_wr_en(engine_owns ? engine_chroma_wr_en[bank] : (load_set_r == 1'(set) && load_chroma_wr_en[bank])),
        .i_wr_addr(engine_owns ? engine_chroma_wr_addr[bank] : load_chroma_wr_addr[bank]),
        .i_wr_data(engine_owns ? engine_chroma_wr_data[bank] : load_chroma_wr_data[bank])
      );
    end
  end

  // filter engine and write-out

  nv_dbf_engine #(
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT)
  ) u_engine (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(engine_start),
    .i_map(map[engine_set_r]),
    .i_ctx(ctx[engine_set_r]),
    .o_busy(engine_busy),
    .o_done(engine_done),
    .o_luma_rd_en(engine_luma_rd_en),
    .o_luma_rd_addr(engine_luma_rd_addr),
    .i_luma_rd_data(luma_rd_data[engine_set_r]),
    .o_luma_wr_en(engine_luma_wr_en),
    .o_luma_wr_addr(engine_luma_wr_addr),
    .o_luma_wr_data(engine_luma_wr_data),
    .o_chroma_rd_en(engine_chroma_rd_en),
    .o_chroma_rd_addr(engine_chroma_rd_addr),
    .i_chroma_rd_data(chroma_rd_data[engine_set_r]),
    .o_chroma_wr_en(engine_chroma_wr_en),
    .o_chroma_wr_addr(engine_chroma_wr_addr),
    .o_chroma_wr_data(engine_chroma_wr_data)
  );

  logic [1:0][63:0] keep;

  assign keep[0] = map[0].keep;
  assign keep[1] = map[1].keep;

  nv_dbf_out u_out (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cmd_valid(cmd_valid),
    .o_cmd_pop(cmd_pop),
    .i_cmd(cmd),
    .i_filtered(filtered_r),
    .i_ctx(ctx),
    .i_keep(keep),
    .o_free(out_free),
    .o_free_set(out_free_set),
    .o_set(out_set),
    .o_luma_rd_en(out_luma_rd_en),
    .o_luma_rd_addr(out_luma_rd_addr),
    .i_luma_rd_data(luma_rd_data[out_set]),
    .o_chroma_rd_en(out_chroma_rd_en),
    .o_chroma_rd_addr(out_chroma_rd_addr),
    .i_chroma_rd_data(chroma_rd_data[out_set]),
    .o_pic_rd_en(pic_rd_en),
    .o_pic_rd_addr(pic_rd_addr),
    .i_pic_rd_data(pic_rd_data),
    .o_pic_free(pic_free),
    .o_dbk_valid(o_dbk_valid),
    .i_dbk_ready(i_dbk_ready),
    .o_dbk(o_dbk)
  );

  // deblocking finds no bitstream errors; its stalls are seen by the stage watchdogs of the error manager
  assign o_err_valid = 1'b0;
  assign o_err       = '0;

`ifndef SYNTHESIS
  property p_loader_owns_free_set;
    @(posedge i_clk) disable iff (!i_rst_n)
      (load_write) |-> !(engine_busy && engine_set_r == load_set_r);
  endproperty
  assert property (p_loader_owns_free_set);

  property p_out_reads_filtered;
    @(posedge i_clk) disable iff (!i_rst_n)
      (|out_luma_rd_en || |out_chroma_rd_en) |-> (filtered_r[out_set] && !(engine_busy && engine_set_r == out_set));
  endproperty
  assert property (p_out_reads_filtered);

  property p_recon_after_collect;
    @(posedge i_clk) disable iff (!i_rst_n)
      (recon_pop && load_state_r == L_IDLE && recon.kind == K_CTU) |-> collected_r[load_set_r];
  endproperty
  assert property (p_recon_after_collect);

  property p_no_recon_abort;
    @(posedge i_clk) disable iff (!i_rst_n) recon_valid |-> recon.kind != K_ABORT;
  endproperty
  assert property (p_no_recon_abort);
`endif

endmodule
