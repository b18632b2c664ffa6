module nv_hdr_ps
  import nv_pkg::*;
  import nv_hdr_pkg::*;
#(
  parameter int unsigned MAX_PIC_WIDTH  = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176,
  parameter int unsigned MAX_BIT_DEPTH  = 10
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_start,
  input  logic [5:0]               i_nal_type,
  input  logic                     i_abort,
  input  addr_t                    i_context_base,
  input  logic [15:0]              i_max_width,
  input  logic [15:0]              i_max_height,
  input  pitch_t                   i_pitch,
  output logic                     o_busy,
  output logic                     o_done,
  output logic                     o_ok,
  output logic [5:0]               o_id,
  output logic [5:0]               o_vps_max_layer_id,
  output logic                     o_fail,
  output err_class_e               o_fail_class,
  output logic [7:0]               o_fail_detail,
  output logic                     o_fail_at_end,
  output logic                     o_at_stop,
  // field reader
  output rd_req_t                  o_rd,
  input  rd_rsp_t                  i_rd,
  // short-term RPS sets of an SPS
  output logic                     o_rps_start,
  output logic [6:0]               o_rps_idx,
  output logic [3:0]               o_rps_max_dec_minus1,
  output logic                     o_rps_commit,
  input  logic                     i_rps_done,
  input  logic                     i_rps_fail,
  input  logic [7:0]               i_rps_fail_detail,
  input  logic [31:0]              i_rps_count_word,
  input  word_t                    i_rps_delta_word,
  // parameter-set RAM
  output logic                     o_ram_en,
  output logic                     o_ram_we,
  output logic [PS_RAM_AW-1:0]     o_ram_addr,
  output word_t                    o_ram_wdata,
  input  word_t                    i_ram_rdata,
  // record write
  output logic                     o_wr_start,
  output addr_t                    o_wr_addr,
  output logic [6:0]               o_wr_words,
  output logic [PS_RAM_AW-1:0]     o_wr_ram_base,
  input  logic                     i_mem_done,
  input  logic                     i_mem_error
);

  localparam logic [5:0] NAL_VPS = 6'd32;
  localparam logic [5:0] NAL_SPS = 6'd33;

  // codes 2 to 54, 57, 62 and 63 belong to nv_hdr_sps, and every code appears in error details
  typedef enum logic [6:0] {
    PS_IDLE   = 7'd0,
    V_WAIT    = 7'd1,
    P_WAIT    = 7'd55,
    P_STAGE   = 7'd56,
    W_RUN     = 7'd58,
    PS_FINISH = 7'd59,
    PS_SPS    = 7'd60
  } ps_state_e;

  ps_state_e               state_r;
  ps_state_e               state_nxt;
  logic                    is_sps_r;
  logic                    is_sps_nxt;
  pps_rec_t                pps;
  logic [MAX_TILE_COLS-1:0][7:0] col_w;
  logic [MAX_TILE_ROWS-1:0][7:0] row_h;
  logic                    pps_start;
  logic                    pps_done;
  logic                    pps_fail;
  err_class_e              pps_fail_class;
  logic [7:0]              pps_fail_detail;
  logic                    pps_fail_at_end;
  logic                    pps_at_stop;
  rd_req_t                 pps_rd;
  logic                    pps_scaling_start;
  logic [5:0]              id_r;
  logic [5:0]              id_nxt;
  logic [2:0]              write_step_r;
  logic [2:0]              write_step_nxt;
  logic                    done_r;
  logic                    done_nxt;
  logic                    ok_r;
  logic                    ok_nxt;
  logic                    hrd_start;
  logic                    vps_start;
  logic                    vps_done;
  logic [3:0]              vps_id;
  logic                    vps_fail;
  err_class_e              vps_fail_class;
  logic [7:0]              vps_fail_detail;
  logic                    vps_fail_at_end;
  logic                    vps_at_stop;
  rd_req_t                 vps_rd;
  logic [2:0]              vps_sub_layers;
  logic                    vps_ptl_start;
  logic                    vps_hrd_start;
  logic                    vps_hrd_common;
  logic                    ptl_start;
  logic                    ptl_done;
  logic                    ptl_profile_ok;
  logic [25:0]             ptl_max_luma_ps;
  logic [14:0]             ptl_max_side;
  logic                    ptl_fail;
  logic [7:0]              ptl_fail_detail;
  rd_req_t                 ptl_rd;
  logic                    hrd_done;
  logic                    hrd_fail;
  logic [7:0]              hrd_fail_detail;
  rd_req_t                 hrd_rd;

  logic                    fail;
  logic                    scaling_start;
  logic                    scaling_default;
  logic                    scaling_done;
  logic                    scaling_fail;
  logic [7:0]              scaling_fail_detail;
  rd_req_t                 scaling_rd;
  logic                    scaling_ram_en;
  logic                    scaling_ram_we;
  logic [PS_RAM_AW-1:0]    scaling_ram_addr;
  word_t                   scaling_ram_wdata;
  err_class_e              fail_class;
  logic [PS_RAM_AW-1:0]    stage_scaling;
  addr_t                   slot_base;
  logic                    psw_start;
  logic                    psw_done;
  logic                    psw_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  sps_rec_t                sps;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0]              sub_layers;
  logic                    sps_start;
  logic                    sps_done;
  logic                    sps_fail;
  err_class_e              sps_fail_class;
  logic [7:0]              sps_fail_detail;
  logic                    sps_fail_at_end;
  logic                    sps_at_stop;
  logic                    sps_id_set;
  logic [5:0]              sps_id;
  rd_req_t                 sps_rd;
  logic                    sps_ram_en;
  logic                    sps_ram_we;
  logic [PS_RAM_AW-1:0]    sps_ram_addr;
  word_t                   sps_ram_wdata;
  logic                    sps_psw_start;
  logic                    sps_ptl_start;
  logic                    sps_hrd_start;
  logic                    sps_scaling_start;

  assign stage_scaling = PS_RAM_AW'(PS_RAM_STAGE) + (is_sps_r ? PS_RAM_AW'(SPS_W_SCALING) : PS_RAM_AW'(PPS_W_SCALING));
  assign slot_base     = is_sps_r ? i_context_base + ADDR_W'({id_r[3:0], 12'd0})
                                  : i_context_base + ADDR_W'(PPS_AREA_BASE) + ADDR_W'({id_r, 11'd0});

  always_comb begin
    state_nxt           = state_r;
    is_sps_nxt          = is_sps_r;
    pps_start           = 1'b0;
    id_nxt              = id_r;
    write_step_nxt      = write_step_r;
    done_nxt            = 1'b0;
    ok_nxt              = ok_r;
    hrd_start           = vps_hrd_start | sps_hrd_start;
    vps_start           = 1'b0;
    sps_start           = 1'b0;
    ptl_start           = vps_ptl_start | sps_ptl_start;
    fail                = 1'b0;
    scaling_start       = sps_scaling_start;
    fail_class          = ERR_SYNTAX_RANGE;
    o_rd     = '{valid: 1'b0, kind: RD_U, width: 6'd1, cont: 1'b0};
    o_ram_en            = 1'b0;
    o_ram_we            = 1'b0;
    o_ram_addr          = '0;
    o_ram_wdata         = '0;
    psw_start           = sps_psw_start;

    case (state_r)
      PS_IDLE: begin
        if (i_start) begin
          is_sps_nxt  = i_nal_type == NAL_SPS;
          ok_nxt      = 1'b0;
          sps_start   = i_nal_type == NAL_SPS;
          pps_start   = i_nal_type != NAL_VPS && i_nal_type != NAL_SPS;
          vps_start   = i_nal_type == NAL_VPS;
          state_nxt   = i_nal_type == NAL_VPS ? V_WAIT : i_nal_type == NAL_SPS ? PS_SPS : P_WAIT;
        end
      end

      // video parameter set in its own parser, with profile_tier_level( ) and hrd_parameters( ) here
      V_WAIT: begin
        o_rd.valid = hrd_rd.valid | ptl_rd.valid | vps_rd.valid;
        o_rd.kind  = rd_kind_e'(({2{hrd_rd.valid}} & hrd_rd.kind) | ({2{ptl_rd.valid}} & ptl_rd.kind) |
                                ({2{vps_rd.valid}} & vps_rd.kind));
        o_rd.width = ({6{hrd_rd.valid}} & hrd_rd.width) | ({6{ptl_rd.valid}} & ptl_rd.width) |
                     ({6{vps_rd.valid}} & vps_rd.width);
        o_rd.cont  = (hrd_rd.valid & hrd_rd.cont) | (ptl_rd.valid & ptl_rd.cont) | (vps_rd.valid & vps_rd.cont);
        if (vps_fail) begin
          fail       = 1'b1;
          fail_class = vps_fail_class;
        end else if (ptl_fail || hrd_fail) begin
          fail = 1'b1;
        end
        if (vps_done) begin
          id_nxt    = 6'(vps_id);
          ok_nxt    = 1'b1;
          state_nxt = PS_FINISH;
        end
      end

      // sequence parameter set in its own parser
      PS_SPS: begin
        o_rd = sps_rd;
        o_ram_en    = sps_ram_en;
        o_ram_we    = sps_ram_we;
        o_ram_addr  = sps_ram_addr;
        o_ram_wdata = sps_ram_wdata;
        if (sps_id_set) begin
          id_nxt = sps_id;
        end
        if (sps_fail) begin
          fail       = 1'b1;
          fail_class = sps_fail_class;
        end
        if (sps_done) begin
          state_nxt = W_RUN;
        end
      end

      // picture parameter set in its own parser, scaling_list_data( ) here
      P_WAIT: begin
        o_rd.valid    = scaling_rd.valid | pps_rd.valid;
        o_rd.kind     = rd_kind_e'(({2{scaling_rd.valid}} & scaling_rd.kind) | ({2{pps_rd.valid}} & pps_rd.kind));
        o_rd.width    = ({6{scaling_rd.valid}} & scaling_rd.width) | ({6{pps_rd.valid}} & pps_rd.width);
        o_rd.cont     = (scaling_rd.valid & scaling_rd.cont) | (pps_rd.valid & pps_rd.cont);
        o_ram_en      = scaling_ram_en;
        o_ram_we      = scaling_ram_we;
        o_ram_addr    = scaling_ram_addr;
        o_ram_wdata   = scaling_ram_wdata;
        scaling_start = pps_scaling_start;
        if (pps_fail) begin
          fail       = 1'b1;
          fail_class = pps_fail_class;
        end else if (scaling_fail) begin
          fail = 1'b1;
        end
        if (pps_done) begin
          id_nxt         = pps.pps_id;
          write_step_nxt = '0;
          state_nxt      = P_STAGE;
        end
      end
      P_STAGE: begin
        o_ram_en   = 1'b1;
        o_ram_we   = 1'b1;
        o_ram_addr = PS_RAM_AW'(PS_RAM_STAGE) + PS_RAM_AW'(write_step_r);
        case (write_step_r)
          3'd0:    o_ram_wdata = word_t'(pps);
          3'd1:    o_ram_wdata = word_t'(col_w);
          default: o_ram_wdata = word_t'(row_h);
        endcase
        write_step_nxt = write_step_r + 3'd1;
        if (write_step_r == 3'd2) begin
          write_step_nxt = '0;
          psw_start      = 1'b1;
          state_nxt      = W_RUN;
        end
      end

      // record write in its own unit
      W_RUN: begin
        if (psw_done) begin
          ok_nxt    = psw_ok;
          state_nxt = PS_FINISH;
        end
      end

      PS_FINISH: begin
        done_nxt  = 1'b1;
        state_nxt = PS_IDLE;
      end

      default: begin
        state_nxt = PS_IDLE;
      end
    endcase

    // a parser that fails stops by itself, and this one waits for the abort that follows, so that its state
    // does not wait for the checks behind the field reader
    if (i_abort) begin
      state_nxt = PS_IDLE;
    end
  end

  assign o_busy               = state_r != PS_IDLE;
  assign o_done               = done_r;
  assign o_ok                 = ok_r;
  assign o_id                 = id_r;
  assign o_fail               = fail && state_r != PS_IDLE;
  assign o_fail_class         = fail_class;
  assign o_fail_at_end        = state_r == PS_SPS ? sps_fail_at_end : vps_fail_at_end || pps_fail_at_end;
  assign o_at_stop            = state_r == PS_SPS ? sps_at_stop : vps_at_stop || pps_at_stop;
  assign o_fail_detail        = state_r == PS_SPS ? sps_fail_detail :
                                scaling_fail ? 8'd128 + scaling_fail_detail :
                                vps_fail ? vps_fail_detail :
                                ptl_fail ? ptl_fail_detail :
                                pps_fail ? pps_fail_detail :
                                hrd_fail ? hrd_fail_detail :
                                8'(state_r);

  nv_hdr_psw u_psw (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(psw_start),
    .i_is_sps(is_sps_r),
    .i_slot_base(slot_base),
    .i_num_st_rps(sps.num_st_rps),
    .i_sps_scaling(sps.scaling_list_enabled),
    .i_pps_scaling(pps.scaling_list_present),
    .o_done(psw_done),
    .o_ok(psw_ok),
    .o_wr_start(o_wr_start),
    .o_wr_addr(o_wr_addr),
    .o_wr_words(o_wr_words),
    .o_wr_ram_base(o_wr_ram_base),
    .i_mem_done(i_mem_done),
    .i_mem_error(i_mem_error)
  );

  nv_hdr_sps #(
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
    .MAX_BIT_DEPTH(MAX_BIT_DEPTH)
  ) u_sps (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(state_r == PS_IDLE && i_start),
    .i_start(sps_start),
    .i_abort(i_abort),
    .i_max_width(i_max_width),
    .i_max_height(i_max_height),
    .i_pitch(i_pitch),
    .o_busy(),
    .o_done(sps_done),
    .o_fail(sps_fail),
    .o_fail_class(sps_fail_class),
    .o_fail_detail(sps_fail_detail),
    .o_fail_at_end(sps_fail_at_end),
    .o_at_stop(sps_at_stop),
    .o_id_set(sps_id_set),
    .o_id(sps_id),
    .o_sps(sps),
    .o_sub_layers(sub_layers),
    .o_rd(sps_rd),
    .i_rd(i_rd),
    .o_rps_start(o_rps_start),
    .o_rps_idx(o_rps_idx),
    .o_rps_commit(o_rps_commit),
    .i_rps_done(i_rps_done),
    .i_rps_fail(i_rps_fail),
    .i_rps_fail_detail(i_rps_fail_detail),
    .i_rps_count_word(i_rps_count_word),
    .i_rps_delta_word(i_rps_delta_word),
    .o_ram_en(sps_ram_en),
    .o_ram_we(sps_ram_we),
    .o_ram_addr(sps_ram_addr),
    .o_ram_wdata(sps_ram_wdata),
    .o_psw_start(sps_psw_start),
    .o_ptl_start(sps_ptl_start),
    .i_ptl_done(ptl_done),
    .i_ptl_profile_ok(ptl_profile_ok),
    .i_max_luma_ps(ptl_max_luma_ps),
    .i_max_side(ptl_max_side),
    .i_ptl_fail(ptl_fail),
    .i_ptl_fail_detail(ptl_fail_detail),
    .i_ptl_rd(ptl_rd),
    .o_scaling_start(sps_scaling_start),
    .o_scaling_default(scaling_default),
    .i_scaling_done(scaling_done),
    .i_scaling_fail(scaling_fail),
    .i_scaling_fail_detail(scaling_fail_detail),
    .i_scaling_rd(scaling_rd),
    .i_scaling_ram_en(scaling_ram_en),
    .i_scaling_ram_we(scaling_ram_we),
    .i_scaling_ram_addr(scaling_ram_addr),
    .i_scaling_ram_wdata(scaling_ram_wdata),
    .o_hrd_start(sps_hrd_start),
    .i_hrd_done(hrd_done),
    .i_hrd_fail(hrd_fail),
    .i_hrd_fail_detail(hrd_fail_detail),
    .i_hrd_rd(hrd_rd)
  );

  nv_hdr_vps u_vps (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(vps_start),
    .i_abort(i_abort),
    .o_done(vps_done),
    .o_id(vps_id),
    .o_fail(vps_fail),
    .o_fail_class(vps_fail_class),
    .o_fail_detail(vps_fail_detail),
    .o_fail_at_end(vps_fail_at_end),
    .o_at_stop(vps_at_stop),
    .o_rd(vps_rd),
    .i_rd(i_rd),
    .o_sub_layers(vps_sub_layers),
    .o_max_layer_id(o_vps_max_layer_id),
    .o_ptl_start(vps_ptl_start),
    .i_ptl_done(ptl_done),
    .o_hrd_start(vps_hrd_start),
    .o_hrd_common(vps_hrd_common),
    .i_hrd_done(hrd_done)
  );

  nv_hdr_ptl u_ptl (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(ptl_start),
    .i_max_sub_layers_minus1(is_sps_r ? sub_layers : vps_sub_layers),
    .i_abort(i_abort),
    .o_done(ptl_done),
    .o_profile_ok(ptl_profile_ok),
    .o_max_luma_ps(ptl_max_luma_ps),
    .o_max_side(ptl_max_side),
    .o_fail(ptl_fail),
    .o_fail_detail(ptl_fail_detail),
    .o_rd(ptl_rd),
    .i_rd(i_rd)
  );

  nv_hdr_hrd u_hrd (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(hrd_start),
    .i_common(is_sps_r || vps_hrd_common),
    .i_max_sub_layers_minus1(is_sps_r ? sps.max_sub_layers_minus1 : vps_sub_layers),
    .i_abort(i_abort),
    .o_busy(),
    .o_done(hrd_done),
    .o_fail(hrd_fail),
    .o_fail_detail(hrd_fail_detail),
    .o_rd(hrd_rd),
    .i_rd(i_rd)
  );

  nv_hdr_pps u_pps (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(pps_start),
    .i_abort(i_abort),
    .o_done(pps_done),
    .o_fail(pps_fail),
    .o_fail_class(pps_fail_class),
    .o_fail_detail(pps_fail_detail),
    .o_fail_at_end(pps_fail_at_end),
    .o_at_stop(pps_at_stop),
    .o_rd(pps_rd),
    .i_rd(i_rd),
    .o_scaling_start(pps_scaling_start),
    .i_scaling_done(scaling_done),
    .o_pps(pps),
    .o_col_w(col_w),
    .o_row_h(row_h)
  );

  nv_hdr_scaling u_scaling (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(scaling_start),
    .i_default(scaling_default),
    .i_abort(i_abort),
    .i_base(stage_scaling),
    .o_busy(),
    .o_done(scaling_done),
    .o_fail(scaling_fail),
    .o_fail_detail(scaling_fail_detail),
    .o_rd(scaling_rd),
    .i_rd(i_rd),
    .o_ram_en(scaling_ram_en),
    .o_ram_we(scaling_ram_we),
    .o_ram_addr(scaling_ram_addr),
    .o_ram_wdata(scaling_ram_wdata),
    .i_ram_rdata(i_ram_rdata)
  );

  assign o_rps_max_dec_minus1 = sps.max_dec_pic_buffering_minus1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r             <= PS_IDLE;
      done_r              <= 1'b0;
      ok_r                <= 1'b0;
      write_step_r        <= '0;
      is_sps_r            <= 1'b0;
    end else begin
      state_r             <= state_nxt;
      done_r              <= done_nxt;
      ok_r                <= ok_nxt;
      write_step_r        <= write_step_nxt;
      is_sps_r            <= is_sps_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    id_r           <= id_nxt;
  end

`ifndef SYNTHESIS
  // the requests are merged by OR, so at most one parser asks at a time
  property p_one_request;
    @(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({hrd_rd.valid, ptl_rd.valid, vps_rd.valid}) && $onehot0({scaling_rd.valid, pps_rd.valid});
  endproperty
  assert property (p_one_request);

  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == PS_IDLE;
  endproperty
  assert property (p_start_idle);

  property p_sps_main_fits;
    @(posedge i_clk) 1'b1 |-> $bits(sps_rec_t) <= 2 * WORD_W && $bits(pps_rec_t) <= WORD_W;
  endproperty
  assert property (p_sps_main_fits);
`endif

endmodule
