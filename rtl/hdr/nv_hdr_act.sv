module nv_hdr_act
  import nv_pkg::*;
  import nv_hdr_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_start,
  input  logic [5:0]                      i_pps_id,
  input  logic                            i_conceal,
  input  logic                            i_irap,
  // job and stream
  input  stream_t                         i_stream,
  input  addr_t                           i_context_base,
  input  logic [15:0]                     i_max_width,
  input  logic [15:0]                     i_max_height,
  input  pitch_t                          i_pitch,
  input  logic [SPS_SLOTS-1:0]            i_sps_valid,
  input  logic                            i_active_valid,
  input  logic [3:0]                      i_active_sps,
  input  logic [31:0]                     i_active_crc,
  input  sps_rec_t                        i_held_sps,
  // events that make the held records stale
  input  logic                            i_job_start,
  input  stream_t                         i_job_stream,
  input  logic                            i_new_sequence,
  input  logic                            i_ps_done,
  input  logic [5:0]                      i_ps_nal_type,
  input  logic [5:0]                      i_ps_id,
  // PPS compared with the picture's
  input  logic                            i_pic_started,
  input  logic                            i_ps_start,
  input  logic                            i_wr_beat_valid,
  input  word_t                           i_wr_beat_data,
  // record loads
  output logic                            o_mem_rd_start,
  output addr_t                           o_mem_addr,
  output logic [6:0]                      o_mem_words,
  output logic [PS_RAM_AW-1:0]            o_mem_ram_base,
  input  logic                            i_mem_beat_valid,
  input  logic [6:0]                      i_mem_beat_index,
  input  word_t                           i_mem_beat_data,
  input  logic                            i_mem_done,
  input  logic                            i_mem_error,
  // tile boundaries
  output logic                            o_tiles_start,
  input  logic                            i_conv_busy,
  input  logic                            i_conv_done,
  input  logic                            i_tiles_ok,
  // result
  output logic                            o_done,
  output logic                            o_fail,
  output err_class_e                      o_fail_class,
  output logic [7:0]                      o_fail_detail,
  output logic                            o_abort,
  output logic [5:0]                      o_pps_id,
  output sps_rec_t                        o_sps,
  output logic [31:0]                     o_sps_crc,
  output logic                            o_pps_changed,
  output pps_rec_t                        o_pps,
  output logic [MAX_TILE_COLS-1:0][7:0]   o_col_w,
  output logic [MAX_TILE_ROWS-1:0][7:0]   o_row_h
);

  localparam logic [5:0] NAL_SPS = 6'd33;
  localparam logic [5:0] NAL_PPS = 6'd34;

  typedef enum logic [1:0] {
    CRC_NONE,
    CRC_SPS,
    CRC_PPS,
    CRC_WRITE
  } crc_target_e;

  typedef enum logic [2:0] {
    A_IDLE,
    A_PPS,
    A_PPS_WAIT,
    A_SPS,
    A_SPS_WAIT,
    A_CHECK,
    A_TILES,
    A_TILES_WAIT
  } act_state_e;

  act_state_e                     state_r;
  act_state_e                     state_nxt;
  logic [5:0]                     pps_id_r;
  logic [5:0]                     pps_id_nxt;
  sps_rec_t                       sps_r;
  sps_rec_t                       sps_nxt;
  pps_rec_t                       pps_r;
  pps_rec_t                       pps_nxt;
  logic [MAX_TILE_COLS-1:0][7:0]  col_w_r;
  logic [MAX_TILE_COLS-1:0][7:0]  col_w_nxt;
  logic [MAX_TILE_ROWS-1:0][7:0]  row_h_r;
  logic [MAX_TILE_ROWS-1:0][7:0]  row_h_nxt;
  logic                           loaded_pps_valid_r;
  logic                           loaded_pps_valid_nxt;
  logic                           loaded_sps_valid_r;
  logic                           loaded_sps_valid_nxt;
  stream_t                        loaded_stream_r;
  stream_t                        loaded_stream_nxt;
  logic [5:0]                     loaded_pps_r;
  logic [5:0]                     loaded_pps_nxt;
  logic [3:0]                     loaded_sps_r;
  logic [3:0]                     loaded_sps_nxt;
  logic                           tiles_valid_r;
  logic                           tiles_valid_nxt;
  logic [31:0]                    crc_r;
  logic                           check_r;
  logic                           check_nxt;
  logic                           crc_change_r;
  logic                           crc_change_nxt;
  logic                           too_big_r;
  logic                           too_big_nxt;
  logic                           limit_bad_r;
  logic                           limit_bad_nxt;
  logic [31:0]                    crc_nxt;
  logic [31:0]                    pps_crc_r;
  logic [31:0]                    pps_crc_nxt;
  logic [31:0]                    write_crc_r;
  logic [31:0]                    write_crc_nxt;
  logic [31:0]                    crc_data;
  logic [31:0]                    crc_data_r;
  crc_target_e                    crc_target;
  crc_target_e                    crc_target_r;
  logic                           crc_first_r;
  logic [31:0]                    crc_state;
  logic [31:0]                    crc_shifted;
  logic [31:0]                    crc_folded;
  logic                           beat_written;
  logic                           pps_beat_written;
  logic                           pps_changed_r;
  logic                           pps_changed_nxt;
  sps_rec_t                       out_sps_r;
  logic signed [7:0]              qp_bd_offset;

  assign qp_bd_offset = 8'(6 * (32'(sps_r.bit_depth_luma) - 8));

  // CRC-32 of the record words that a write covers, beat 0 first; an SPS sent again within a coded video
  // sequence, and a PPS sent again within a picture, must have the content of the one in use
  localparam logic [31:0] CRC_POLY = 32'h04c1_1db7;

  // the CRC is linear, so a word's update is the word's own CRC from zero XORed with the old CRC shifted
  // through WORD_W zero bits; both are taken as XOR trees over constant masks to keep them shallow
  function automatic logic [31:0][WORD_W-1:0] crc_data_masks();
    logic [31:0][WORD_W-1:0] masks;
    logic [31:0]             c;
    masks = '0;
    c     = CRC_POLY;
    for (int i = 0; i < WORD_W; i++) begin
      for (int k = 0; k < 32; k++) begin
        masks[k][i] = c[k];
      end
      c = {c[30:0], 1'b0} ^ (c[31] ? CRC_POLY : 32'h0);
    end
    return masks;
  endfunction

  function automatic logic [31:0][31:0] crc_state_masks();
    logic [31:0][31:0] masks;
    logic [31:0]       c;
    masks = '0;
    for (int j = 0; j < 32; j++) begin
      c = 32'(1) << j;
      for (int i = 0; i < WORD_W; i++) begin
        c = {c[30:0], 1'b0} ^ (c[31] ? CRC_POLY : 32'h0);
      end
      for (int k = 0; k < 32; k++) begin
        masks[k][j] = c[k];
      end
    end
    return masks;
  endfunction

  localparam logic [31:0][WORD_W-1:0] CRC_DATA_MASKS  = crc_data_masks();
  localparam logic [31:0][31:0]       CRC_STATE_MASKS = crc_state_masks();

  // word part in the beat's cycle, state part in the next; loads and writes never overlap, so they share it
  always_comb begin
    case (crc_target_r)
      CRC_SPS: crc_state = crc_r;
      CRC_PPS: crc_state = pps_crc_r;
      default: crc_state = write_crc_r;
    endcase
    if (crc_first_r) begin
      crc_state = 32'hffff_ffff;
    end
    for (int k = 0; k < 32; k++) begin
      crc_data[k]    = ^((i_wr_beat_valid ? i_wr_beat_data : i_mem_beat_data) & CRC_DATA_MASKS[k]);
      crc_shifted[k] = ^(crc_state & CRC_STATE_MASKS[k]);
    end
  end

  assign crc_folded = crc_shifted ^ crc_data_r;

  assign beat_written = i_mem_beat_index < 7'(SPS_W_RPS) ||
                        (i_mem_beat_index >= 7'(SPS_W_LT) && i_mem_beat_index < 7'(SPS_W_SCALING)) ||
                        i_mem_beat_index < 7'(SPS_W_RPS) + sps_r.num_st_rps ||
                        (i_mem_beat_index >= 7'(SPS_W_SCALING) && sps_r.scaling_list_enabled);

  assign pps_beat_written = i_mem_beat_index < 7'(PPS_W_SCALING) || pps_r.scaling_list_present;

  always_comb begin
    crc_target = CRC_NONE;
    if (i_wr_beat_valid) begin
      crc_target = CRC_WRITE;
    end else if (i_mem_beat_valid && state_r == A_SPS_WAIT && beat_written) begin
      crc_target = CRC_SPS;
    end else if (i_mem_beat_valid && state_r == A_PPS_WAIT && pps_beat_written) begin
      crc_target = CRC_PPS;
    end
  end

  // the write CRC restarts with each parameter set, because every run of a write counts its beats from 0
  always_comb begin
    crc_nxt       = crc_target_r == CRC_SPS ? crc_folded : crc_r;
    pps_crc_nxt   = crc_target_r == CRC_PPS ? crc_folded : pps_crc_r;
    write_crc_nxt = crc_target_r == CRC_WRITE ? crc_folded : write_crc_r;
    if (i_ps_start) begin
      write_crc_nxt = 32'hffff_ffff;
    end
  end

  // a PPS under the picture's id with other content marks the picture up to its end
  always_comb begin
    pps_changed_nxt = pps_changed_r;
    if (!i_pic_started) begin
      pps_changed_nxt = 1'b0;
    end else if (i_ps_done && i_ps_nal_type == NAL_PPS && i_ps_id == pps_id_r && write_crc_r != pps_crc_r) begin
      pps_changed_nxt = 1'b1;
    end
  end

  always_comb begin
    state_nxt            = state_r;
    check_nxt            = 1'b0;
    crc_change_nxt       = crc_change_r;
    too_big_nxt          = too_big_r;
    limit_bad_nxt        = limit_bad_r;
    pps_id_nxt           = pps_id_r;
    sps_nxt              = sps_r;
    pps_nxt              = pps_r;
    col_w_nxt            = col_w_r;
    row_h_nxt            = row_h_r;
    loaded_pps_valid_nxt = loaded_pps_valid_r;
    loaded_sps_valid_nxt = loaded_sps_valid_r;
    loaded_stream_nxt    = loaded_stream_r;
    loaded_pps_nxt       = loaded_pps_r;
    loaded_sps_nxt       = loaded_sps_r;
    tiles_valid_nxt      = tiles_valid_r;
    o_mem_rd_start       = 1'b0;
    o_mem_addr           = '0;
    o_mem_words          = '0;
    o_mem_ram_base       = '0;
    o_tiles_start        = 1'b0;
    o_done               = 1'b0;
    o_fail               = 1'b0;
    o_fail_class         = ERR_PARAM_SET;
    o_abort              = 1'b0;

    // a parameter-set record written over the loaded one
    if (i_ps_done && i_stream == loaded_stream_r) begin
      if (i_ps_nal_type == NAL_SPS && i_ps_id[3:0] == loaded_sps_r) begin
        loaded_sps_valid_nxt = 1'b0;
      end
      if (i_ps_nal_type == NAL_PPS && i_ps_id == loaded_pps_r) begin
        loaded_pps_valid_nxt = 1'b0;
      end
    end
    if (i_job_start && i_new_sequence && i_job_stream == loaded_stream_r) begin
      loaded_pps_valid_nxt = 1'b0;
      loaded_sps_valid_nxt = 1'b0;
    end

    case (state_r)
      A_IDLE: begin
        if (i_start) begin
          pps_id_nxt = i_pps_id;
          state_nxt  = A_PPS;
        end
      end

      // PPS record, then its SPS record, each skipped when already loaded
      A_PPS: begin
        if (loaded_pps_valid_r && loaded_stream_r == i_stream && loaded_pps_r == pps_id_r) begin
          state_nxt = A_SPS;
        end else begin
          o_mem_rd_start       = 1'b1;
          o_mem_addr           = i_context_base + ADDR_W'(PPS_AREA_BASE) + ADDR_W'({pps_id_r, 11'd0});
          o_mem_words          = 7'(PPS_WORDS);
          o_mem_ram_base       = PS_RAM_AW'(PS_RAM_PPS);
          loaded_pps_valid_nxt = 1'b0;
          tiles_valid_nxt      = 1'b0;
          state_nxt            = A_PPS_WAIT;
        end
      end
      A_PPS_WAIT: begin
        if (i_mem_beat_valid) begin
          case (i_mem_beat_index)
            7'(PPS_W_MAIN): pps_nxt   = pps_rec_t'(i_mem_beat_data[$bits(pps_rec_t)-1:0]);
            7'(PPS_W_COLS): col_w_nxt = i_mem_beat_data[$bits(col_w_r)-1:0];
            7'(PPS_W_ROWS): row_h_nxt = i_mem_beat_data[$bits(row_h_r)-1:0];
            default: begin
            end
          endcase
        end
        if (i_mem_done) begin
          if (i_mem_error) begin
            o_abort   = 1'b1;
            state_nxt = A_IDLE;
          end else begin
            loaded_pps_valid_nxt = 1'b1;
            loaded_stream_nxt    = i_stream;
            loaded_pps_nxt       = pps_id_r;
            if (loaded_stream_r != i_stream) begin
              loaded_sps_valid_nxt = 1'b0;
            end
            state_nxt = A_SPS;
          end
        end
      end
      A_SPS: begin
        if (!i_sps_valid[pps_r.sps_id] ||
            (!i_irap && !i_conceal && i_active_valid && pps_r.sps_id != i_active_sps)) begin
          o_fail = 1'b1;
        end else if (loaded_sps_valid_r && loaded_stream_r == i_stream && loaded_sps_r == pps_r.sps_id) begin
          state_nxt = A_CHECK;
        end else begin
          o_mem_rd_start       = 1'b1;
          o_mem_addr           = i_context_base + ADDR_W'({pps_r.sps_id, 12'd0});
          o_mem_words          = 7'(SPS_WORDS);
          o_mem_ram_base       = PS_RAM_AW'(PS_RAM_SPS);
          loaded_sps_valid_nxt = 1'b0;
          tiles_valid_nxt      = 1'b0;
          state_nxt            = A_SPS_WAIT;
        end
      end
      A_SPS_WAIT: begin
        if (i_mem_beat_valid && i_mem_beat_index == 7'(SPS_W_MAIN)) begin
          sps_nxt = sps_rec_t'((2 * WORD_W)'(i_mem_beat_data));
        end
        if (i_mem_beat_valid && i_mem_beat_index == 7'(SPS_W_MAIN + 1)) begin
          sps_nxt = sps_rec_t'({i_mem_beat_data, WORD_W'((2 * WORD_W)'(sps_r))});
        end
        if (i_mem_done) begin
          if (i_mem_error) begin
            o_abort   = 1'b1;
            state_nxt = A_IDLE;
          end else begin
            loaded_sps_valid_nxt = 1'b1;
            loaded_sps_nxt       = pps_r.sps_id;
            state_nxt            = A_CHECK;
          end
        end
      end

      // limits of the PPS that depend on its SPS, checked for the pair in use: the comparisons are
      // registered in the first cycle and raise the fault in the second, to keep them apart from the error
      // capture
      A_CHECK: begin
        if (!check_r) begin
          check_nxt      = 1'b1;
          crc_change_nxt = !i_irap && !i_conceal && i_active_valid && crc_r != i_active_crc;
          // a row of samples above 8 bits takes two bytes each, and must fit the job's pitch
          too_big_nxt    = 32'(sps_r.width) > 32'(i_max_width) || 32'(sps_r.height) > 32'(i_max_height) ||
                           (32'(sps_r.width) << (sps_r.bit_depth_luma > 4'd8 || sps_r.bit_depth_chroma > 4'd8)) >
                           32'(i_pitch);
          limit_bad_nxt  = $signed({pps_r.init_qp_minus26[6], pps_r.init_qp_minus26}) < -(8'sd26 + qp_bd_offset) ||
                           pps_r.diff_cu_qp_delta_depth > sps_r.log2_ctb - sps_r.log2_min_cb ||
                           pps_r.log2_parallel_merge_level > sps_r.log2_ctb ||
                           (pps_r.scaling_list_present && !sps_r.scaling_list_enabled) ||
                           (pps_r.tiles_enabled && (CTB_X_W'(pps_r.num_tile_cols_minus1) >= sps_r.width_ctbs ||
                                                    CTB_Y_W'(pps_r.num_tile_rows_minus1) >= sps_r.height_ctbs));
        end else if (crc_change_r) begin
          o_fail = 1'b1;
        end else if (too_big_r) begin
          o_fail       = 1'b1;
          o_fail_class = ERR_UNSUPPORTED;
        end else if (limit_bad_r) begin
          o_fail = 1'b1;
        end else begin
          state_nxt = tiles_valid_r ? A_TILES_WAIT : A_TILES;
        end
      end
      A_TILES: begin
        if (!i_conv_busy) begin
          o_tiles_start = 1'b1;
          state_nxt     = A_TILES_WAIT;
        end
      end
      A_TILES_WAIT: begin
        if (tiles_valid_r || i_conv_done) begin
          if (!i_tiles_ok) begin
            o_fail = 1'b1;
          end else begin
            tiles_valid_nxt = 1'b1;
            o_done          = 1'b1;
            state_nxt       = A_IDLE;
          end
        end
      end

      default: begin
        state_nxt = A_IDLE;
      end
    endcase

    if (o_fail) begin
      state_nxt = A_IDLE;
    end
  end

  assign o_fail_detail = 8'd160 + 8'(state_r);
  assign o_pps_id      = pps_id_r;
  // a whole picture concealed after the active SPS changed within its sequence takes the active one
  // the fields are registered after the choice of the held ones, as the CRC compare would otherwise sit in
  // front of every field that the parsers take from the SPS; they settle in the cycle after the load, ahead of
  // the checks
  assign o_sps         = out_sps_r;
  assign o_sps_crc     = crc_r;
  assign o_pps_changed = pps_changed_r;
  assign o_pps         = pps_r;
  assign o_col_w       = col_w_r;
  assign o_row_h       = row_h_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r            <= A_IDLE;
      check_r            <= 1'b0;
      loaded_pps_valid_r <= 1'b0;
      loaded_sps_valid_r <= 1'b0;
      tiles_valid_r      <= 1'b0;
      crc_target_r       <= CRC_NONE;
      pps_changed_r      <= 1'b0;
    end else begin
      state_r            <= state_nxt;
      check_r            <= check_nxt;
      loaded_pps_valid_r <= loaded_pps_valid_nxt;
      loaded_sps_valid_r <= loaded_sps_valid_nxt;
      tiles_valid_r      <= tiles_valid_nxt;
      crc_target_r       <= crc_target;
      pps_changed_r      <= pps_changed_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pps_id_r        <= pps_id_nxt;
    crc_change_r    <= crc_change_nxt;
    too_big_r       <= too_big_nxt;
    limit_bad_r     <= limit_bad_nxt;
    sps_r           <= sps_nxt;
    pps_r           <= pps_nxt;
    col_w_r         <= col_w_nxt;
    row_h_r         <= row_h_nxt;
    loaded_stream_r <= loaded_stream_nxt;
    loaded_pps_r    <= loaded_pps_nxt;
    loaded_sps_r    <= loaded_sps_nxt;
    crc_r           <= crc_nxt;
    out_sps_r       <= i_conceal && crc_r != i_active_crc ? i_held_sps : sps_r;
    pps_crc_r       <= pps_crc_nxt;
    write_crc_r     <= write_crc_nxt;
    crc_data_r      <= crc_data;
    crc_first_r     <= !i_wr_beat_valid && i_mem_beat_index == 7'(SPS_W_MAIN);
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == A_IDLE;
  endproperty
  assert property (p_start_idle);

  property p_one_result;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_done, o_fail, o_abort});
  endproperty
  assert property (p_one_result);

  // the records in use are those that were loaded for this stream
  property p_done_loaded;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> (loaded_pps_valid_r && loaded_sps_valid_r && loaded_stream_r == i_stream);
  endproperty
  assert property (p_done_loaded);

  // the record arrives in word order, so the covered words are known from word 0
  logic [6:0] last_beat_r;

  always_ff @(posedge i_clk) begin
    if (i_mem_beat_valid) begin
      last_beat_r <= i_mem_beat_index;
    end
  end

  property p_beats_in_order;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_mem_beat_valid && (state_r == A_SPS_WAIT || state_r == A_PPS_WAIT) &&
       i_mem_beat_index != 7'(SPS_W_MAIN)) |->
      i_mem_beat_index == last_beat_r + 7'd1;
  endproperty
  assert property (p_beats_in_order);

  // a written record is complete in its CRC before the parameter set is reported done
  property p_write_crc_settled;
    @(posedge i_clk) disable iff (!i_rst_n) i_ps_done |-> crc_target_r == CRC_NONE;
  endproperty
  assert property (p_write_crc_settled);

  property p_no_beats_overlap;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_wr_beat_valid && i_mem_beat_valid);
  endproperty
  assert property (p_no_beats_overlap);
`endif

endmodule
