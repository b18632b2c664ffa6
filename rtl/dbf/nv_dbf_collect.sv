module nv_dbf_collect
  import nv_pkg::*;
  import nv_dbf_pkg::*;
(
  input  logic          i_clk,
  input  logic          i_rst_n,
  // lf and motion_edge heads, popped here
  input  logic          i_lf_valid,
  output logic          o_lf_pop,
  input  lf_rec_t       i_lf,
  input  logic          i_edge_valid,
  output logic          o_edge_pop,
  input  edge_rec_t     i_edge,
  // map sets, one per working-store set: a CTU starts in a free set, and its collection ends with a pulse
  input  logic [1:0]    i_set_free,
  output logic          o_start,
  output logic          o_collected,
  output logic          o_abort,
  output logic          o_set,
  output map_t [1:0]    o_map,
  output ctu_ctx_t [1:0] o_ctx,
  // commands to the output
  output logic          o_cmd_valid,
  input  logic          i_cmd_ready,
  output cmd_t          o_cmd,
  // picture store: beats written here, a slot given back once the output has sent its beats
  output logic          o_pic_wr_en,
  output logic [PIC_STORE_AW-1:0] o_pic_wr_addr,
  output logic [PARAM_W-1:0] o_pic_wr_data,
  input  logic          i_pic_free
);

  typedef enum logic [2:0] {
    C_IDLE,
    C_LF,
    C_EDGE_SEEK,
    C_EDGE,
    C_DONE
  } state_e;

  state_e      state_r;
  state_e      state_nxt;
  logic        set_r;
  logic        aborted_r;
  map_t [1:0]  map_r;
  ctu_ctx_t [1:0] ctx_r;

  // the whole parameter records are kept; this unit reads some of their fields
  /* verilator lint_off UNUSEDSIGNAL */
  pic_param_t   pic_r;
  logic         tile_right;
  slice_param_t slice_r;
  /* verilator lint_on UNUSEDSIGNAL */

  logic        pic_slot_r;
  logic        pic_out_slot_r;
  logic [1:0]  pic_busy_r;
  logic        pic_last_beat;
  logic        lf_pop;
  logic        edge_pop;
  logic        start_ctu;
  logic        finish_ctu;
  logic        cmd_push;
  cmd_t        cmd;
  lf_cu_t      lf_cu;
  lf_tu_t      lf_tu;
  param_beat_t lf_beat;
  ctu_info_t   lf_info;

  assign lf_beat = param_beat_t'(i_lf.payload[$bits(param_beat_t)-1:0]);
  assign lf_info = ctu_info_t'(i_lf.payload[CTU_INFO_W-1:0]);
  assign lf_cu   = lf_cu_t'(i_lf.payload[$bits(lf_cu_t)-1:0]);
  assign lf_tu   = lf_tu_t'(i_lf.payload[$bits(lf_tu_t)-1:0]);

  // a picture's beats go to the store and its last beat becomes one command; a CTU waits for a free set
  assign pic_last_beat = int'(lf_beat.index) == PIC_PARAM_BEATS - 1;

  always_comb begin
    state_nxt  = state_r;
    lf_pop     = 1'b0;
    edge_pop   = 1'b0;
    start_ctu  = 1'b0;
    finish_ctu = 1'b0;
    cmd_push   = 1'b0;
    cmd        = '0;
    cmd.set    = set_r;
    cmd.beat   = lf_beat;
    case (state_r)
      C_IDLE: begin
        if (i_lf_valid) begin
          if (i_lf.kind == K_PIC) begin
            cmd.kind = CMD_PIC;
            cmd.set  = pic_slot_r;
            if (!pic_busy_r[pic_slot_r]) begin
              cmd_push = pic_last_beat && i_cmd_ready;
              lf_pop   = !pic_last_beat || i_cmd_ready;
            end
          end else if (i_lf.kind == K_PIC_END) begin
            cmd.kind = CMD_PIC_END;
            cmd_push = i_cmd_ready;
            lf_pop   = i_cmd_ready;
          end else if (i_lf.kind == K_CTU) begin
            if (i_set_free[set_r]) begin
              start_ctu = 1'b1;
              lf_pop    = 1'b1;
              state_nxt = C_LF;
            end
          end else begin
            lf_pop = 1'b1;
          end
        end
      end
      C_LF: begin
        if (i_lf_valid) begin
          lf_pop = 1'b1;
          if (i_lf.kind == K_CTU_END || i_lf.kind == K_ABORT) begin
            state_nxt = C_EDGE_SEEK;
          end
        end
      end
      C_EDGE_SEEK: begin
        if (i_edge_valid) begin
          edge_pop = 1'b1;
          if (i_edge.kind == K_CTU) begin
            state_nxt = C_EDGE;
          end
        end
      end
      C_EDGE: begin
        if (i_edge_valid) begin
          edge_pop = 1'b1;
          if (i_edge.kind == K_CTU_END || i_edge.kind == K_ABORT) begin
            state_nxt = C_DONE;
          end
        end
      end
      C_DONE: begin
        if (aborted_r) begin
          state_nxt = C_IDLE;
        end else begin
          cmd.kind = CMD_CTU;
          cmd_push = i_cmd_ready;
          if (i_cmd_ready) begin
            finish_ctu = 1'b1;
            state_nxt  = C_IDLE;
          end
        end
      end
      default: state_nxt = C_IDLE;
    endcase
  end

  // block and segment ranges of a CU or TU
  function automatic logic [7:0] block_range(input logic [5:0] position, input logic [2:0] log2_size);
    logic [7:0] range;
    for (int block = 0; block < 8; block++) begin
      range[block] = 6'(block * 8) >= position && 7'(block * 8) < 7'(position) + (7'd1 << log2_size);
    end
    return range;
  endfunction

  function automatic logic [15:0] quarter_range(input logic [5:0] position, input logic [2:0] log2_size);
    logic [15:0] range;
    for (int quarter = 0; quarter < 16; quarter++) begin
      range[quarter] = 6'(quarter * 4) >= position && 7'(quarter * 4) < 7'(position) + (7'd1 << log2_size);
    end
    return range;
  endfunction

  // the next CTB column starts another tile
  always_comb begin
    tile_right = 1'b0;
    for (int column = 1; column < MAX_TILE_COLS; column++) begin
      if (5'(column) < pic_r.num_tile_cols
          && pic_r.tile_col_start[CTB_X_W * column +: CTB_X_W] == lf_info.ctb_x + 1'b1) begin
        tile_right = pic_r.tiles_enabled;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= C_IDLE;
      set_r          <= 1'b0;
      aborted_r      <= 1'b0;
      pic_slot_r     <= 1'b0;
      pic_out_slot_r <= 1'b0;
      pic_busy_r     <= 2'b00;
    end else begin
      state_r <= state_nxt;
      if (start_ctu) begin
        aborted_r <= 1'b0;
      end else if (lf_pop && state_r == C_LF && i_lf.kind == K_ABORT) begin
        aborted_r <= 1'b1;
      end else if (edge_pop && state_r == C_EDGE && i_edge.kind == K_ABORT) begin
        aborted_r <= 1'b1;
      end
      if (finish_ctu) begin
        set_r <= !set_r;
      end
      if (cmd_push && cmd.kind == CMD_PIC) begin
        pic_slot_r             <= !pic_slot_r;
        pic_busy_r[pic_slot_r] <= 1'b1;
      end
      if (i_pic_free) begin
        pic_busy_r[pic_out_slot_r] <= 1'b0;
        pic_out_slot_r             <= !pic_out_slot_r;
      end
    end
  end

  assign o_pic_wr_en   = lf_pop && state_r == C_IDLE && i_lf.kind == K_PIC && int'(lf_beat.index) < PIC_PARAM_BEATS;
  assign o_pic_wr_addr = pic_store_addr(pic_slot_r, PIC_STORE_AW'(lf_beat.index));
  assign o_pic_wr_data = lf_beat.word;

  // parameter shadows
  logic pic_wr;
  logic slice_wr;

  assign pic_wr   = lf_pop && state_r == C_IDLE && i_lf.kind == K_PIC;
  assign slice_wr = lf_pop && state_r == C_IDLE && i_lf.kind == K_SLICE;

  nv_param_shadow #(
    .RECORD_W($bits(pic_param_t))
  ) u_pic (
    .i_clk(i_clk),
    .i_wr(pic_wr),
    .i_index(lf_beat.index),
    .i_word(lf_beat.word),
    .o_record(pic_r)
  );

  nv_param_shadow #(
    .RECORD_W($bits(slice_param_t))
  ) u_slice (
    .i_clk(i_clk),
    .i_wr(slice_wr),
    .i_index(lf_beat.index),
    .i_word(lf_beat.word),
    .o_record(slice_r)
  );

  // maps
  always_ff @(posedge i_clk) begin
    if (start_ctu) begin
      map_r[set_r]            <= '0;
      ctx_r[set_r].info       <= lf_info;
      ctx_r[set_r].sao        <= '0;
      ctx_r[set_r].pic        <= pic_r;
      ctx_r[set_r].slice      <= slice_r;
      ctx_r[set_r].tile_right <= tile_right;
    end

    if (lf_pop && state_r == C_LF && i_lf.kind == K_DATA) begin
      case (i_lf.beat_kind)
        LF_SAO: ctx_r[set_r].sao <= sao_param_t'(i_lf.payload[$bits(sao_param_t)-1:0]);
        LF_CU: begin
          logic [7:0]  rows;
          logic [7:0]  cols;
          logic [15:0] quarters_y;
          logic [15:0] quarters_x;
          rows       = block_range(lf_cu.y, lf_cu.log2_size);
          cols       = block_range(lf_cu.x, lf_cu.log2_size);
          quarters_y = quarter_range(lf_cu.y, lf_cu.log2_size);
          quarters_x = quarter_range(lf_cu.x, lf_cu.log2_size);
          for (int row = 0; row < 8; row++) begin
            for (int col = 0; col < 8; col++) begin
              if (rows[row] && cols[col]) begin
                map_r[set_r].qp[8 * row + col]    <= lf_cu.qp_y;
                map_r[set_r].intra[8 * row + col] <= lf_cu.intra || lf_cu.pcm;
                map_r[set_r].keep[8 * row + col]  <= lf_cu.transquant_bypass
                                                     || (lf_cu.pcm && pic_r.pcm_loop_filter_disabled);
              end
            end
          end
          // the boundary of a coding unit is a transform edge, with or without a transform tree
          for (int segment = 0; segment < 16; segment++) begin
            if (quarters_y[segment]) begin
              map_r[set_r].v_tu[16 * 32'(lf_cu.x >> 3) + segment] <= 1'b1;
            end
            if (quarters_x[segment]) begin
              map_r[set_r].h_tu[16 * 32'(lf_cu.y >> 3) + segment] <= 1'b1;
            end
          end
        end
        LF_TU: begin
          logic [15:0] quarters_y;
          logic [15:0] quarters_x;
          quarters_y = quarter_range(lf_tu.y, lf_tu.log2_size);
          quarters_x = quarter_range(lf_tu.x, lf_tu.log2_size);
          for (int row = 0; row < 16; row++) begin
            for (int col = 0; col < 16; col++) begin
              if (quarters_y[row] && quarters_x[col]) begin
                map_r[set_r].cbf[16 * row + col] <= lf_tu.cbf_luma;
              end
            end
          end
          for (int segment = 0; segment < 16; segment++) begin
            if (quarters_y[segment] && lf_tu.x[2:0] == 3'd0) begin
              map_r[set_r].v_tu[16 * 32'(lf_tu.x >> 3) + segment] <= 1'b1;
            end
            if (quarters_x[segment] && lf_tu.y[2:0] == 3'd0) begin
              map_r[set_r].h_tu[16 * 32'(lf_tu.y >> 3) + segment] <= 1'b1;
            end
          end
        end
        default: begin
        end
      endcase
    end

    if (edge_pop && state_r == C_EDGE && i_edge.kind == K_DATA) begin
      case (i_edge.beat_kind)
        EDGE_V_PU: map_r[set_r].v_pu <= i_edge.payload[127:0];
        EDGE_V_MV: map_r[set_r].v_mv <= i_edge.payload[127:0];
        EDGE_H_PU: map_r[set_r].h_pu <= i_edge.payload[127:0];
        default:   map_r[set_r].h_mv <= i_edge.payload[127:0];
      endcase
    end
  end

  assign o_lf_pop        = lf_pop;
  assign o_edge_pop      = edge_pop;
  assign o_start         = start_ctu;
  assign o_collected     = finish_ctu;
  assign o_abort         = state_r == C_DONE && aborted_r;
  assign o_set           = set_r;
  assign o_map           = map_r;
  assign o_ctx           = ctx_r;
  assign o_cmd_valid     = cmd_push;
  assign o_cmd           = cmd;

`ifndef SYNTHESIS
  // both streams abort the same CTUs
  property p_same_abort;
    @(posedge i_clk) disable iff (!i_rst_n)
      (edge_pop && state_r == C_EDGE && (i_edge.kind == K_CTU_END || i_edge.kind == K_ABORT))
      |-> ((i_edge.kind == K_ABORT) == aborted_r);
  endproperty
  assert property (p_same_abort);

  property p_lf_ctu_order;
    @(posedge i_clk) disable iff (!i_rst_n)
      (lf_pop && state_r == C_LF) |-> (i_lf.kind inside {K_DATA, K_CTU_END, K_ABORT});
  endproperty
  assert property (p_lf_ctu_order);
`endif

endmodule
