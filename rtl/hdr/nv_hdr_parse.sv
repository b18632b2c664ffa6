module nv_hdr_parse
  import nv_pkg::*;
  import nv_hdr_pkg::*;
#(
  parameter int unsigned MAX_PIC_WIDTH = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176,
  parameter int unsigned MAX_BIT_DEPTH = 10
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic [5:0]                  i_act_pps_id,
  input  logic                        i_act_start,
  input  logic                        i_conceal_mode,
  input  logic                        i_conv_busy,
  input  logic                        i_conv_done,
  input  logic                        i_conv_tiles_ok,
  /* verilator lint_off UNUSEDSIGNAL */
  input  nv_pkg::ring_port_t          i_hring,
  input  nv_pkg::job_start_t          i_job,
  /* verilator lint_on UNUSEDSIGNAL */
  input  nv_axi_pkg::mem_rd_data_t    i_ps_rd_data,
  input  logic                        i_ps_rd_data_valid,
  input  logic                        i_ps_rd_req_ready,
  input  logic                        i_psw_wr_data_ready,
  input  logic                        i_psw_wr_req_ready,
  input  nv_axi_pkg::mem_wr_rsp_t     i_psw_wr_rsp,
  input  logic                        i_psw_wr_rsp_valid,
  input  job_start_t                  i_cur_job,
  /* verilator lint_off UNUSEDSIGNAL */
  input  stream_misc_t                i_misc,
  input  sps_rec_t                    i_held,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                        i_nal_is_irap,
  input  logic [5:0]                  i_nal_type,
  input  logic [2:0]                  i_tid,
  input  logic [PS_RAM_AW-1:0]        i_out_ram_addr,
  input  logic                        i_out_ram_en,
  input  poc_t                        i_pic_poc,
  input  logic                        i_pic_started,
  input  logic                        i_ps_abort,
  input  logic                        i_ps_start,
  input  logic                        i_rd_flush,
  input  logic [6:0]                  i_rps_idx,
  input  logic                        i_rps_in_slice,
  input  logic [3:0]                  i_rps_max_dec,
  input  logic                        i_slice_abort,
  input  logic                        i_slice_refused,
  input  logic                        i_slice_act_done,
  input  slice_ctx_t                  i_slice_ctx,
  input  logic                        i_slice_start,
  input  logic                        i_state_load_start,
  input  rd_kind_e                    i_top_rd_kind,
  input  logic                        i_top_rd_valid,
  input  logic [5:0]                  i_top_rd_width,
  output logic                        o_act_done,
  output logic                        o_act_fail,
  output err_class_e                  o_act_fail_class,
  output logic [7:0]                  o_act_fail_detail,
  output logic                        o_act_mem_abort,
  output logic [5:0]                  o_act_pps,
  output logic [31:0]                 o_act_sps_crc,
  output logic [MAX_TILE_COLS-1:0][7:0] o_col_w,
  output logic                        o_conv_tiles_start,
  output logic                        o_mem_busy,
  output logic                        o_mem_ram_en,
  output logic                        o_mem_rd_start,
  output logic                        o_mem_wr_start,
  output nv_axi_pkg::mem_rd_req_t     o_ps_rd_req,
  output logic                        o_ps_rd_req_valid,
  output nv_axi_pkg::mem_wr_data_t    o_psw_wr_data,
  output logic                        o_psw_wr_data_valid,
  output nv_axi_pkg::mem_wr_req_t     o_psw_wr_req,
  output logic                        o_psw_wr_req_valid,
  output logic [31:0]                 o_out_entry,
  output logic [8:0]                  o_out_entry_index,
  output logic                        o_out_entry_we,
  output logic [4:0]                  o_out_weight_index,
  output logic                        o_out_weight_we,
  output pps_rec_t                    o_pps,
  output logic                        o_ps_busy,
  output logic                        o_ps_done,
  output logic                        o_ps_fail,
  output err_class_e                  o_ps_fail_class,
  output logic [7:0]                  o_ps_fail_detail,
  output logic                        o_ps_fail_at_end,
  output logic                        o_ps_at_stop,
  output logic [5:0]                  o_ps_id,
  output logic                        o_ps_ok,
  output logic [5:0]                  o_ps_max_layer_id,
  output logic                        o_ps_ram_en,
  output logic                        o_ps_rd_valid,
  output logic [6:0]                  o_ps_rps_idx,
  output logic [3:0]                  o_ps_rps_max_dec,
  output word_t                       o_ram_rdata,
  output logic [5:0]                  o_rd_advance,
  output logic                        o_rd_done,
  output logic                        o_rd_overflow,
  output logic                        o_rd_trunc,
  output logic                        o_rd_start,
  output logic                        o_rd_long,
  output logic [31:0]                 o_rd_value,
  output logic [MAX_TILE_ROWS-1:0][7:0] o_row_h,
  output logic                        o_rps_busy,
  output logic [4:0]                  o_rps_num_neg,
  output logic [4:0]                  o_rps_num_pos,
  output logic                        o_rps_ram_en,
  output logic                        o_rps_rd_valid,
  output logic [15:0][15:0]           o_rps_s0,
  output logic [15:0][15:0]           o_rps_s1,
  output logic [15:0]                 o_rps_used0,
  output logic [15:0]                 o_rps_used1,
  output slice_hdr_t                  o_sh,
  output logic                        o_slice_act_req,
  output logic                        o_slice_done,
  output logic                        o_slice_drop,
  output logic                        o_slice_fail,
  output err_class_e                  o_slice_fail_class,
  output logic [7:0]                  o_slice_fail_detail,
  output fail_at_e                    o_slice_fail_at,
  output logic                        o_slice_ram_en,
  output logic                        o_slice_rd_valid,
  output logic                        o_slice_rps_flag,
  output logic                        o_slice_poc_flag,
  output logic                        o_slice_poc_valid,
  output logic                        o_slice_col_flag,
  input  logic                        i_poc_in_dpb,
  output logic                        o_slice_addr_flag,
  output logic [6:0]                  o_slice_rps_idx,
  output logic                        o_slice_skip,
  output weight_t                     o_slice_weight,
  output sps_rec_t                    o_sps
);

  addr_t                   mem_addr;
  word_t                   mem_beat_data;
  logic [6:0]              mem_beat_index;
  logic                    mem_beat_valid;
  logic                    mem_done;
  logic                    mem_error;
  logic [PS_RAM_AW-1:0]    mem_ram_addr;
  logic [PS_RAM_AW-1:0]    mem_ram_base;
  word_t                   mem_ram_wdata;
  logic                    mem_ram_we;
  logic [6:0]              mem_words;
  logic [PS_RAM_AW-1:0]    ps_ram_addr;
  word_t                   ps_ram_wdata;
  logic                    pps_changed;
  logic                    ps_ram_we;
  rd_req_t                 ps_rd;
  rd_rsp_t                 rd_rsp;
  logic                    ps_rps_commit;
  logic                    ps_rps_start;
  addr_t                   ps_wr_addr;
  logic [PS_RAM_AW-1:0]    ps_wr_ram_base;
  logic                    ps_wr_start;
  logic [6:0]              ps_wr_words;
  logic [PS_RAM_AW-1:0]    ram_addr;
  logic                    ram_en;
  word_t                   ram_wdata;
  logic                    ram_we;
  rd_kind_e                rd_kind;
  logic                    rd_valid;
  logic                    rd_tail_bad;
  logic                    rd_tail_ok;
  logic [5:0]              rd_width;
  logic [31:0]             rps_count_word;
  word_t                   rps_delta_word;
  logic                    rps_done;
  logic                    rps_fail;
  logic [7:0]              rps_fail_detail;
  logic [PS_RAM_AW-1:0]    rps_ram_addr;
  rd_kind_e                rps_rd_kind;
  logic [5:0]              rps_rd_width;
  logic [PS_RAM_AW-1:0]    slice_ram_addr;
  rd_kind_e                slice_rd_kind;
  logic [5:0]              slice_rd_width;
  logic                    slice_rps_load;
  logic                    slice_rps_start;
  addr_t                   top_mem_addr;
  logic [PS_RAM_AW-1:0]    top_mem_ram_base;
  logic                    top_mem_rd_start;
  logic [6:0]              top_mem_words;

  // one requester at a time, so the request is an OR of the masked ones rather than a priority chain in
  // front of the reader
  always_comb begin
    rd_valid   = i_top_rd_valid | o_rps_rd_valid | o_slice_rd_valid | o_ps_rd_valid;
    rd_kind    = rd_kind_e'(({2{i_top_rd_valid}} & i_top_rd_kind) | ({2{o_rps_rd_valid}} & rps_rd_kind) |
                            ({2{o_slice_rd_valid}} & slice_rd_kind) | ({2{o_ps_rd_valid}} & ps_rd.kind));
    rd_width   = ({6{i_top_rd_valid}} & i_top_rd_width) | ({6{o_rps_rd_valid}} & rps_rd_width) |
                 ({6{o_slice_rd_valid}} & slice_rd_width) | ({6{o_ps_rd_valid}} & ps_rd.width);
  end

  assign o_ps_rd_valid = ps_rd.valid;
  assign rd_rsp        = '{done: o_rd_done, value: o_rd_value, tail_ok: rd_tail_ok, tail_bad: rd_tail_bad};

  // a read that begins an element, whose position a fault of the read names
  assign o_rd_start = rd_valid && !(o_ps_rd_valid && ps_rd.cont);

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = ps_ram_wdata;
    if (o_mem_ram_en) begin
      ram_en    = 1'b1;
      ram_we    = mem_ram_we;
      ram_addr  = mem_ram_addr;
      ram_wdata = mem_ram_wdata;
    end else if (o_ps_ram_en) begin
      ram_en   = 1'b1;
      ram_we   = ps_ram_we;
      ram_addr = ps_ram_addr;
    end else if (o_rps_ram_en) begin
      ram_en   = 1'b1;
      ram_addr = rps_ram_addr;
    end else if (i_out_ram_en) begin
      ram_en   = 1'b1;
      ram_addr = i_out_ram_addr;
    end else if (o_slice_ram_en) begin
      ram_en   = 1'b1;
      ram_addr = slice_ram_addr;
    end
  end

  assign o_mem_wr_start = ps_wr_start;
  assign o_mem_rd_start = top_mem_rd_start;
  assign mem_addr     = ps_wr_start ? ps_wr_addr : top_mem_addr;
  assign mem_words    = ps_wr_start ? ps_wr_words : top_mem_words;
  assign mem_ram_base = ps_wr_start ? ps_wr_ram_base : top_mem_ram_base;

  nv_hdr_bits u_bits (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_hring.valid),
    .i_window(i_hring.window),
    .i_avail(i_hring.avail),
    .i_nal_end(i_hring.nal_end),
    .i_flush(i_rd_flush),
    .i_req_valid(rd_valid),
    .i_kind(rd_kind),
    .i_width(rd_width),
    .o_done(o_rd_done),
    .o_value(o_rd_value),
    .o_trunc(o_rd_trunc),
    .o_overflow(o_rd_overflow),
    .o_advance(o_rd_advance),
    .o_long(o_rd_long),
    .o_tail_ok(rd_tail_ok),
    .o_tail_bad(rd_tail_bad)
  );

  nv_hdr_slice u_slice (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(i_slice_start),
    .i_abort(i_slice_abort),
    .i_refused(i_slice_refused),
    .i_nal_type(i_nal_type),
    .i_tid(i_tid),
    .i_max_dec_minus1(i_rps_max_dec),
    .i_pic_started(i_pic_started),
    .i_pic_poc(i_pic_poc),
    .i_first_pic(i_misc.first_pic),
    .i_rasl_skip(i_misc.rasl_skip),
    .i_prev_tid0_poc(i_misc.prev_tid0_poc),
    .i_irap_valid(i_misc.irap_valid),
    .i_irap_poc(i_misc.irap_poc),
    .i_active_pps(i_misc.active_pps),
    .i_pps_valid(i_misc.pps_valid),
    .i_pps_changed(pps_changed),
    .i_ctx(i_slice_ctx),
    .i_bit_pos(i_hring.bit_pos[2:0]),
    .o_act_req(o_slice_act_req),
    .i_act_done(i_slice_act_done),
    .o_done(o_slice_done),
    .o_skip(o_slice_skip),
    .o_drop(o_slice_drop),
    .o_fail(o_slice_fail),
    .o_fail_class(o_slice_fail_class),
    .o_fail_detail(o_slice_fail_detail),
    .o_fail_at(o_slice_fail_at),
    .o_hdr(o_sh),
    .o_rps_flag(o_slice_rps_flag),
    .o_poc_flag(o_slice_poc_flag),
    .o_poc_valid(o_slice_poc_valid),
    .o_col_flag(o_slice_col_flag),
    .i_poc_in_dpb(i_poc_in_dpb),
    .o_addr_flag(o_slice_addr_flag),
    .o_rd_valid(o_slice_rd_valid),
    .o_rd_kind(slice_rd_kind),
    .o_rd_width(slice_rd_width),
    .i_rd_done(o_rd_done),
    .i_rd_value(o_rd_value),
    .o_rps_start(slice_rps_start),
    .o_rps_load(slice_rps_load),
    .o_rps_idx(o_slice_rps_idx),
    .i_rps_done(rps_done),
    .i_rps_fail(rps_fail),
    .i_rps_fail_detail(rps_fail_detail),
    .i_rps_num_neg(o_rps_num_neg),
    .i_rps_num_pos(o_rps_num_pos),
    .i_rps_used0(o_rps_used0),
    .i_rps_used1(o_rps_used1),
    .o_ram_en(o_slice_ram_en),
    .o_ram_addr(slice_ram_addr),
    .i_ram_rdata(o_ram_rdata),
    .o_weight_we(o_out_weight_we),
    .o_weight_index(o_out_weight_index),
    .o_weight(o_slice_weight),
    .o_entry_we(o_out_entry_we),
    .o_entry_index(o_out_entry_index),
    .o_entry(o_out_entry)
  );

  nv_hdr_ps #(
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
    .MAX_BIT_DEPTH(MAX_BIT_DEPTH)
  ) u_ps (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(i_ps_start),
    .i_nal_type(i_nal_type),
    .i_abort(i_ps_abort),
    .i_context_base(i_cur_job.context_base),
    .i_max_width(i_cur_job.rec.max_width),
    .i_max_height(i_cur_job.rec.max_height),
    .i_pitch(i_cur_job.rec.pitch),
    .o_busy(o_ps_busy),
    .o_done(o_ps_done),
    .o_ok(o_ps_ok),
    .o_id(o_ps_id),
    .o_vps_max_layer_id(o_ps_max_layer_id),
    .o_fail(o_ps_fail),
    .o_fail_class(o_ps_fail_class),
    .o_fail_detail(o_ps_fail_detail),
    .o_fail_at_end(o_ps_fail_at_end),
    .o_at_stop(o_ps_at_stop),
    .o_rd(ps_rd),
    .i_rd(rd_rsp),
    .o_rps_start(ps_rps_start),
    .o_rps_idx(o_ps_rps_idx),
    .o_rps_max_dec_minus1(o_ps_rps_max_dec),
    .o_rps_commit(ps_rps_commit),
    .i_rps_done(rps_done),
    .i_rps_fail(rps_fail),
    .i_rps_fail_detail(rps_fail_detail),
    .i_rps_count_word(rps_count_word),
    .i_rps_delta_word(rps_delta_word),
    .o_ram_en(o_ps_ram_en),
    .o_ram_we(ps_ram_we),
    .o_ram_addr(ps_ram_addr),
    .o_ram_wdata(ps_ram_wdata),
    .i_ram_rdata(o_ram_rdata),
    .o_wr_start(ps_wr_start),
    .o_wr_addr(ps_wr_addr),
    .o_wr_words(ps_wr_words),
    .o_wr_ram_base(ps_wr_ram_base),
    .i_mem_done(mem_done),
    .i_mem_error(mem_error)
  );

  nv_hdr_strps u_strps (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(slice_rps_start || ps_rps_start),
    .i_in_slice(i_rps_in_slice),
    .i_idx(i_rps_idx),
    .i_max_dec_minus1(i_rps_max_dec),
    .i_load_start(slice_rps_load),
    .i_commit(ps_rps_commit),
    .i_abort(i_ps_abort),
    .o_done(rps_done),
    .o_fail(rps_fail),
    .o_fail_detail(rps_fail_detail),
    .o_busy(o_rps_busy),
    .o_rd_valid(o_rps_rd_valid),
    .o_rd_kind(rps_rd_kind),
    .o_rd_width(rps_rd_width),
    .i_rd_done(o_rd_done),
    .i_rd_value(o_rd_value),
    .o_ram_en(o_rps_ram_en),
    .o_ram_addr(rps_ram_addr),
    .i_ram_rdata(o_ram_rdata),
    .o_num_neg(o_rps_num_neg),
    .o_num_pos(o_rps_num_pos),
    .o_used_s0(o_rps_used0),
    .o_used_s1(o_rps_used1),
    .o_s0(o_rps_s0),
    .o_s1(o_rps_s1),
    .o_count_word(rps_count_word),
    .o_delta_word(rps_delta_word)
  );

  nv_hdr_mem u_mem (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_wr_start(o_mem_wr_start),
    .i_rd_start(o_mem_rd_start),
    .i_job(i_cur_job.job),
    .i_addr(mem_addr),
    .i_words(mem_words),
    .i_ram_base(mem_ram_base),
    .o_busy(o_mem_busy),
    .o_done(mem_done),
    .o_error(mem_error),
    .o_beat_valid(mem_beat_valid),
    .o_beat_index(mem_beat_index),
    .o_beat_data(mem_beat_data),
    .o_ram_en(o_mem_ram_en),
    .o_ram_we(mem_ram_we),
    .o_ram_addr(mem_ram_addr),
    .o_ram_wdata(mem_ram_wdata),
    .i_ram_rdata(o_ram_rdata),
    .o_rd_req_valid(o_ps_rd_req_valid),
    .i_rd_req_ready(i_ps_rd_req_ready),
    .o_rd_req(o_ps_rd_req),
    .i_rd_data_valid(i_ps_rd_data_valid),
    .i_rd_data(i_ps_rd_data),
    .o_wr_req_valid(o_psw_wr_req_valid),
    .i_wr_req_ready(i_psw_wr_req_ready),
    .o_wr_req(o_psw_wr_req),
    .o_wr_data_valid(o_psw_wr_data_valid),
    .i_wr_data_ready(i_psw_wr_data_ready),
    .o_wr_data(o_psw_wr_data),
    .i_wr_rsp_valid(i_psw_wr_rsp_valid),
    .i_wr_rsp(i_psw_wr_rsp)
  );

  nv_ram_1p #(
    .WIDTH(WORD_W),
    .DEPTH(PS_RAM_DEPTH)
  ) u_ps_ram (
    .i_clk(i_clk),
    // the RAM is left alone while the control state is still leaving reset
    .i_en(ram_en && i_rst_n),
    .i_we(ram_we),
    .i_addr(ram_addr),
    .i_wdata(ram_wdata),
    .o_rdata(o_ram_rdata)
  );

  nv_hdr_act u_act (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(i_act_start),
    .i_pps_id(i_act_pps_id),
    .i_conceal(i_conceal_mode),
    .i_irap(i_nal_is_irap),
    .i_stream(i_cur_job.rec.stream),
    .i_context_base(i_cur_job.context_base),
    .i_max_width(i_cur_job.rec.max_width),
    .i_max_height(i_cur_job.rec.max_height),
    .i_pitch(i_cur_job.rec.pitch),
    .i_sps_valid(i_misc.sps_valid),
    .i_active_valid(i_misc.active_valid),
    .i_active_sps(i_misc.active_sps),
    .i_active_crc(i_misc.active_crc),
    .i_held_sps(i_held),
    .i_job_start(i_state_load_start),
    .i_job_stream(i_job.rec.stream),
    .i_new_sequence(i_job.rec.flags[JOB_FLAG_NEW_SEQUENCE]),
    .i_ps_done(o_ps_done),
    .i_ps_nal_type(i_nal_type),
    .i_ps_id(o_ps_id),
    .i_pic_started(i_pic_started),
    .i_ps_start(i_ps_start),
    .i_wr_beat_valid(o_psw_wr_data_valid && i_psw_wr_data_ready),
    .i_wr_beat_data(o_psw_wr_data.data),
    .o_mem_rd_start(top_mem_rd_start),
    .o_mem_addr(top_mem_addr),
    .o_mem_words(top_mem_words),
    .o_mem_ram_base(top_mem_ram_base),
    .i_mem_beat_valid(mem_beat_valid),
    .i_mem_beat_index(mem_beat_index),
    .i_mem_beat_data(mem_beat_data),
    .i_mem_done(mem_done),
    .i_mem_error(mem_error),
    .o_tiles_start(o_conv_tiles_start),
    .i_conv_busy(i_conv_busy),
    .i_conv_done(i_conv_done),
    .i_tiles_ok(i_conv_tiles_ok),
    .o_done(o_act_done),
    .o_fail(o_act_fail),
    .o_fail_class(o_act_fail_class),
    .o_fail_detail(o_act_fail_detail),
    .o_abort(o_act_mem_abort),
    .o_pps_id(o_act_pps),
    .o_sps(o_sps),
    .o_sps_crc(o_act_sps_crc),
    .o_pps_changed(pps_changed),
    .o_pps(o_pps),
    .o_col_w(o_col_w),
    .o_row_h(o_row_h)
  );

`ifndef SYNTHESIS
  // a record write and a record load never start together, as the shared address shows only one
  property p_one_memory_start;
    @(posedge i_clk) disable iff (!i_rst_n) !(ps_wr_start && top_mem_rd_start);
  endproperty
  assert property (p_one_memory_start);

  // the job-end marker is never read as data, so the reader takes the ring's valid alone
  property p_no_read_at_job_end;
    @(posedge i_clk) disable iff (!i_rst_n) (rd_valid && i_hring.valid) |-> !i_hring.job_end;
  endproperty
  assert property (p_no_read_at_job_end);
`endif

endmodule
