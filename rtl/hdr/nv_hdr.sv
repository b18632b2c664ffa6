module nv_hdr #(
  parameter int unsigned NUM_STREAMS = 16,
  parameter int unsigned MAX_PIC_WIDTH = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176,
  parameter int unsigned MAX_BIT_DEPTH = 10,
  parameter int unsigned PIC_IDS = 1 << nv_pkg::PIC_ID_W
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_job_valid,
  output logic o_job_ready,
  input  nv_pkg::job_start_t i_job,
  input  logic i_kill_valid,
  input  nv_pkg::job_t i_kill,
  input  nv_pkg::ring_port_t i_hring,
  output nv_pkg::ring_ctl_t o_hring_ctl,
  input  logic i_la_valid,
  output logic o_la_ready,
  input  nv_pkg::lookahead_t i_la,
  output logic o_ps_rd_req_valid,
  input  logic i_ps_rd_req_ready,
  output nv_axi_pkg::mem_rd_req_t o_ps_rd_req,
  input  logic i_ps_rd_data_valid,
  input  nv_axi_pkg::mem_rd_data_t i_ps_rd_data,
  output logic o_psw_wr_req_valid,
  input  logic i_psw_wr_req_ready,
  output nv_axi_pkg::mem_wr_req_t o_psw_wr_req,
  output logic o_psw_wr_data_valid,
  input  logic i_psw_wr_data_ready,
  output nv_axi_pkg::mem_wr_data_t o_psw_wr_data,
  input  logic i_psw_wr_rsp_valid,
  input  nv_axi_pkg::mem_wr_rsp_t i_psw_wr_rsp,
  output logic o_slice_valid,
  input  logic i_slice_ready,
  output nv_pkg::slice_rec_t o_slice,
  output logic o_pic_info_valid,
  output nv_pkg::pic_info_t o_pic_info,
  input  logic i_job_done_valid,
  input  nv_pkg::job_t i_job_done,
  input  logic i_job_done_damaged,
  input  nv_pkg::pic_release_t i_release,
  output logic o_err_valid,
  output nv_pkg::err_event_t o_err
);

  import nv_pkg::*;
  import nv_hdr_pkg::*;

  localparam logic [5:0] NAL_RADL_N   = 6'd6;
  localparam logic [5:0] NAL_RASL_N   = 6'd8;
  localparam logic [5:0] NAL_RASL_R   = 6'd9;
  localparam logic [5:0] NAL_BLA_W_LP = 6'd16;
  localparam logic [5:0] NAL_IDR_W    = 6'd19;
  localparam logic [5:0] NAL_IDR_N    = 6'd20;
  localparam logic [5:0] NAL_CRA      = 6'd21;
  localparam logic [5:0] NAL_VPS      = 6'd32;
  localparam logic [5:0] NAL_SPS      = 6'd33;
  localparam logic [5:0] NAL_PPS      = 6'd34;
  localparam logic [5:0] NAL_EOS      = 6'd36;

  typedef enum logic [6:0] {
    H_IDLE,
    H_JOB_LOAD,
    H_JOB_RELEASE,
    H_NAL_WAIT,
    H_NAL_HDR,
    H_NAL_DONE,
    H_NAL_GAP,
    H_PS,
    H_LA_POP,
    H_SLICE,
    H_ACT,
    H_PIC_RPS,
    H_PIC_FINISH,
    H_PIC_FINISH_WAIT,
    H_PIC_ALLOC,
    H_PIC_RELEASE,
    H_PIC_INFO,
    H_PIC_EMIT,
    H_PIC_EMIT_WAIT,
    H_LIST,
    H_LIST_WAIT,
    H_SEG,
    H_SEG_WAIT,
    H_SLICE_EMIT,
    H_SLICE_EMIT_WAIT,
    H_HANDOVER,
    H_JOB_END,
    H_CONCEAL,
    H_END_EMIT,
    H_END_WAIT,
    H_LA_END,
    H_JOB_ACK,
    H_JOB_STORE,
    H_JOB_STORE_WAIT
  } hdr_state_e;

  hdr_state_e              state_r;
  hdr_state_e              state_nxt;

  // job
  job_start_t              job_r;
  job_start_t              job_nxt;
  logic                    killed_r;
  logic                    killed_nxt;
  logic [MAX_JOBS-1:0]     kill_pending_r;
  logic [MAX_JOBS-1:0]     kill_pending_nxt;
  stream_misc_t            misc_r;
  stream_misc_t            misc_nxt;
  logic                    pic_started_r;
  logic                    pic_started_nxt;
  logic                    vcl_seen_r;
  logic                    vcl_seen_nxt;
  logic                    skipped_r;
  logic                    skipped_nxt;
  logic                    conceal_mode_r;
  logic                    conceal_mode_nxt;
  logic                    abandon_r;
  logic                    abandon_nxt;
  logic                    drop_r;
  logic                    drop_nxt;
  // jobs whose picture is still being written, by job slot
  logic [MAX_JOBS-1:0]     slot_busy_r;
  logic [MAX_JOBS-1:0]     slot_busy_nxt;
  pic_id_t [MAX_JOBS-1:0]  slot_pic_r;
  pic_id_t [MAX_JOBS-1:0]  slot_pic_nxt;

  // NAL unit
  logic [5:0]              nal_type_r;
  logic [5:0]              nal_type_nxt;
  logic [2:0]              tid_r;
  logic [2:0]              tid_nxt;
  logic [BITPOS_W-1:0]     elem_pos_r;
  logic [BITPOS_W-1:0]     rps_pos_r;

  // active parameter sets; their ids and a few SPS fields are not needed past activation
  /* verilator lint_off UNUSEDSIGNAL */
  sps_rec_t                sps;
  pps_rec_t                pps;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MAX_TILE_COLS-1:0][7:0] col_w;
  logic [MAX_TILE_ROWS-1:0][7:0] row_h;
  logic                    act_start;
  logic [5:0]              act_pps_id;
  logic                    act_done;
  logic                    act_fail;
  err_class_e              act_fail_class;
  logic [7:0]              act_fail_detail;
  logic                    act_mem_abort;
  logic [5:0]              act_pps;
  logic [31:0]             act_sps_crc;

  // slice segment header
  logic                    seg_start;
  logic                    seg_done;
  ctb_addr_t               seg_ts;
  ctb_addr_t               prev_segment_ts_r;
  ctb_addr_t               prev_segment_ts_nxt;
  ctb_addr_t               end_ts;

  // parsed slice segment header and its parser
  slice_hdr_t              sh;
  slice_ctx_t              slice_ctx;
  logic                    slice_start;
  logic                    slice_act_done;
  logic                    slice_act_req;
  logic                    slice_done;
  logic                    slice_skip;
  logic                    slice_rps_flag;
  logic                    slice_drop;
  logic                    slice_fail;
  err_class_e              slice_fail_class;
  logic [7:0]              slice_fail_detail;
  logic                    slice_rd_valid;
  rd_kind_e                slice_rd_kind;
  logic [5:0]              slice_rd_width;
  logic                    slice_rps_start;
  logic                    slice_rps_load;
  logic [6:0]              slice_rps_idx;
  logic                    slice_ram_en;
  logic [PS_RAM_AW-1:0]    slice_ram_addr;
  weight_t                 slice_weight;
  logic                    slice_abort;
  logic                    out_weight_we;
  logic [4:0]              out_weight_index;
  logic                    out_entry_we;
  logic [8:0]              out_entry_index;
  logic [31:0]             out_entry;

  // loop state
  logic                    walk_start;
  logic                    walk_done;
  logic                    walk_mark_all;

  // picture
  poc_t                    pic_poc_r;
  poc_t                    pic_poc_nxt;
  slot_t                   pic_slot_r;
  slot_t                   pic_slot_nxt;
  logic                    pic_slot_valid_r;
  logic                    pic_slot_valid_nxt;
  pic_id_t                 pic_id_r;
  pic_id_t                 pic_id_nxt;
  logic                    pic_damaged_r;
  logic                    pic_damaged_nxt;
  logic                    pic_info_valid_r;
  logic                    pic_info_valid_nxt;
  pic_info_t               pic_info_r;
  pic_info_t               pic_info_nxt;
  err_event_t              err_r;
  err_event_t              err_nxt;
  logic                    err_valid_r;
  logic                    err_valid_nxt;

  // field reader
  logic                    rd_valid;
  rd_kind_e                rd_kind;
  logic [5:0]              rd_width;
  logic                    top_rd_valid;
  rd_kind_e                top_rd_kind;
  logic [5:0]              top_rd_width;
  logic                    rd_done;
  logic [31:0]             rd_value;
  logic                    rd_trunc;
  logic                    rd_overflow;
  logic [5:0]              rd_advance;
  logic                    rd_flush;
  logic                    rd_tail_ok;
  logic                    rd_tail_bad;

  // sub-block connections
  logic                    ps_start;
  logic                    ps_abort;
  logic                    ps_busy;
  logic                    ps_done;
  logic                    ps_ok;
  logic [5:0]              ps_id;
  logic                    ps_fail;
  err_class_e              ps_fail_class;
  logic [7:0]              ps_fail_detail;
  logic                    ps_rd_valid;
  rd_kind_e                ps_rd_kind;
  logic [5:0]              ps_rd_width;
  logic                    ps_rps_start;
  logic [6:0]              ps_rps_idx;
  logic [3:0]              ps_rps_max_dec;
  logic                    ps_rps_commit;
  logic                    ps_ram_en;
  logic                    ps_ram_we;
  logic [PS_RAM_AW-1:0]    ps_ram_addr;
  word_t                   ps_ram_wdata;
  logic                    ps_wr_start;
  addr_t                   ps_wr_addr;
  logic [6:0]              ps_wr_words;
  logic [PS_RAM_AW-1:0]    ps_wr_ram_base;

  logic                    rps_in_slice;
  logic [6:0]              rps_idx;
  logic [3:0]              rps_max_dec;
  logic                    rps_done;
  logic                    rps_fail;
  logic [7:0]              rps_fail_detail;
  logic                    rps_busy;
  logic                    rps_rd_valid;
  rd_kind_e                rps_rd_kind;
  logic [5:0]              rps_rd_width;
  logic                    rps_ram_en;
  logic [PS_RAM_AW-1:0]    rps_ram_addr;
  logic [4:0]              rps_num_neg;
  logic [4:0]              rps_num_pos;
  logic [15:0]             rps_used0;
  logic [15:0]             rps_used1;
  logic [15:0][15:0]       rps_s0;
  logic [15:0][15:0]       rps_s1;
  logic [31:0]             rps_count_word;
  word_t                   rps_delta_word;

  logic                    mem_wr_start;
  logic                    mem_rd_start;
  addr_t                   mem_addr;
  logic [6:0]              mem_words;
  logic [PS_RAM_AW-1:0]    mem_ram_base;
  logic                    mem_busy;
  logic                    mem_done;
  logic                    mem_error;
  logic                    mem_beat_valid;
  logic [6:0]              mem_beat_index;
  word_t                   mem_beat_data;
  logic                    mem_ram_en;
  logic                    mem_ram_we;
  logic [PS_RAM_AW-1:0]    mem_ram_addr;
  word_t                   mem_ram_wdata;
  logic                    top_mem_rd_start;
  addr_t                   top_mem_addr;
  logic [6:0]              top_mem_words;
  logic [PS_RAM_AW-1:0]    top_mem_ram_base;

  logic                    ram_en;
  logic                    ram_we;
  logic [PS_RAM_AW-1:0]    ram_addr;
  word_t                   ram_wdata;
  word_t                   ram_rdata;

  logic                    state_load_start;
  logic                    state_store_start;
  logic                    state_done;
  logic                    state_busy;
  logic                    state_clear;
  logic                    state_misc_valid;
  stream_misc_t            state_misc;
  logic                    state_entry_valid;
  slot_t                   state_entry_slot;
  dpb_entry_t              state_entry;

  dpb_entry_t [DPB_SIZE-1:0] dpb_entries;
  logic                    dpb_rps_begin;
  logic                    dpb_mark_all;
  logic                    dpb_rps_valid;
  logic [2:0]              dpb_rps_kind;
  poc_t                    dpb_rps_poc;
  logic                    dpb_rps_lsb_only;
  logic                    dpb_missing;
  logic [7:0]              dpb_missing_poc;
  logic                    dpb_finish;
  logic                    dpb_finish_done;
  slot_t                   dpb_cur_slot;
  logic                    dpb_full;
  logic [DPB_SIZE-1:0]     dpb_release;
  logic                    dpb_conceal_valid;
  slot_t                   dpb_conceal_slot;
  logic                    dpb_uses_damaged;
  logic                    dpb_insert;
  dpb_entry_t              dpb_insert_entry;
  logic                    dpb_list_start;
  logic                    dpb_list_done;
  ref_entry_t [MAX_REFS-1:0] dpb_list0;
  ref_entry_t [MAX_REFS-1:0] dpb_list1;
  logic [4:0]              dpb_num_curr;
  logic [DPB_SIZE-1:0]     dpb_in_flight;
  logic [MAX_JOBS-1:0]     dpb_ref_jobs;
  logic                    conceal_valid_r;
  logic                    conceal_valid_nxt;
  slot_t                   conceal_slot_r;
  slot_t                   conceal_slot_nxt;

  logic                    conv_tiles_start;
  logic                    conv_tiles_ok;
  logic [MAX_TILE_COLS-1:0][CTB_X_W-1:0] conv_col_start;
  logic [MAX_TILE_ROWS-1:0][CTB_Y_W-1:0] conv_row_start;
  logic                    conv_start;
  ctb_addr_t               conv_addr_rs;
  ctb_addr_t               conv_addr_ts;
  logic                    conv_busy;
  logic                    conv_done;

  logic                    out_pic_start;
  logic                    out_slice_start;
  logic                    out_end_start;
  logic                    out_busy;
  logic                    out_done;
  logic                    out_ram_en;
  logic [PS_RAM_AW-1:0]    out_ram_addr;

  // picture numbers
  logic                    ids_free_valid;
  pic_id_t                 ids_free_id;
  logic                    ids_alloc;
  logic                    ids_drop;
  logic [DPB_SIZE-1:0]     ids_drop_mask;
  pic_id_t [DPB_SIZE-1:0]  ids_entry_ids;
  logic                    ids_gather;
  logic                    ids_retire;
  logic                    ids_busy;
  logic [DPB_SIZE-1:0]     ids_release_valid;
  pic_id_t [DPB_SIZE-1:0]  ids_release_id;
  logic                    ids_load_damaged;
  logic                    free_id_busy;
  logic                    mark;
  pic_id_t                 mark_id;
  dpb_entry_t              load_entry;

  pic_param_t              pic_param;
  slice_param_t            slice_param;

  // derived values
  logic                    nal_is_slice;
  logic                    nal_is_irap;
  logic                    nal_is_idr;
  logic                    nal_is_rasl;
  logic                    nal_is_slnr;
  logic                    fail;
  err_class_e              fail_class;
  logic                    no_rasl;
  poc_t                    max_lsb;
  poc_t                    lsb_mask;
  logic                    act_abort;

  assign nal_is_slice = nal_type_r <= 6'd9 || (nal_type_r >= NAL_BLA_W_LP && nal_type_r <= NAL_CRA);
  assign nal_is_irap  = nal_type_r >= NAL_BLA_W_LP && nal_type_r <= 6'd23;
  assign nal_is_idr   = nal_type_r == NAL_IDR_W || nal_type_r == NAL_IDR_N;
  assign nal_is_rasl  = nal_type_r == NAL_RASL_N || nal_type_r == NAL_RASL_R;
  assign nal_is_slnr  = nal_type_r <= 6'd14 && !nal_type_r[0];
  assign no_rasl      = nal_is_idr || (nal_type_r >= NAL_BLA_W_LP && nal_type_r <= 6'd18) ||
                        (nal_type_r == NAL_CRA && misc_r.first_pic);

  // picture order count LSB mask of the active SPS
  assign max_lsb  = 32'd1 << sps.log2_max_poc_lsb;
  assign lsb_mask = max_lsb - 32'd1;

  // a reference is in flight while the job that decodes it has not completed
  always_comb begin
    for (int s = 0; s < DPB_SIZE; s++) begin
      dpb_in_flight[s] = slot_busy_r[dpb_entries[s].job] && slot_pic_r[dpb_entries[s].job] == dpb_entries[s].pic_id;
    end
  end

  // a number comes back to the free list once its picture left every DPB, but its job may still be running
  always_comb begin
    free_id_busy = 1'b0;
    for (int j = 0; j < MAX_JOBS; j++) begin
      if (slot_busy_r[j] && slot_pic_r[j] == ids_free_id) begin
        free_id_busy = 1'b1;
      end
    end
  end

  // damage reported at a completion, for whichever stream's picture the job wrote
  assign mark    = i_job_done_valid && i_job_done_damaged && slot_busy_r[i_job_done];
  assign mark_id = slot_pic_r[i_job_done];

  always_comb begin
    for (int s = 0; s < DPB_SIZE; s++) begin
      ids_entry_ids[s] = dpb_entries[s].pic_id;
    end
  end

  always_comb begin
    load_entry         = state_entry;
    load_entry.damaged = state_entry.damaged || ids_load_damaged;
  end

  nv_hdr_params u_params (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_job(job_r),
    .i_poc(pic_poc_r),
    .i_slot(pic_slot_r),
    .i_pic_id(pic_id_r),
    .i_release_valid(ids_release_valid),
    .i_release_id(ids_release_id),
    .i_sps(sps),
    .i_pps(pps),
    .i_col_start(conv_col_start),
    .i_row_start(conv_row_start),
    .i_entries(dpb_entries),
    .i_in_flight(dpb_in_flight),
    .i_conceal_valid(conceal_valid_r),
    .i_conceal_slot(conceal_slot_r),
    .i_hdr(sh),
    .i_segment_ts(seg_ts),
    .i_end_ts(end_ts),
    .i_list0(dpb_list0),
    .i_list1(dpb_list1),
    .o_pic_param(pic_param),
    .o_slice_param(slice_param),
    .o_slice_ctx(slice_ctx)
  );

  // the header parser owns the reader unless a sub-parser is running
  always_comb begin
    rd_valid = top_rd_valid;
    rd_kind  = top_rd_kind;
    rd_width = top_rd_width;
    if (rps_rd_valid) begin
      rd_valid = 1'b1;
      rd_kind  = rps_rd_kind;
      rd_width = rps_rd_width;
    end else if (slice_rd_valid) begin
      rd_valid = 1'b1;
      rd_kind  = slice_rd_kind;
      rd_width = slice_rd_width;
    end else if (ps_rd_valid) begin
      rd_valid = 1'b1;
      rd_kind  = ps_rd_kind;
      rd_width = ps_rd_width;
    end
  end

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = ps_ram_wdata;
    if (mem_ram_en) begin
      ram_en    = 1'b1;
      ram_we    = mem_ram_we;
      ram_addr  = mem_ram_addr;
      ram_wdata = mem_ram_wdata;
    end else if (ps_ram_en) begin
      ram_en   = 1'b1;
      ram_we   = ps_ram_we;
      ram_addr = ps_ram_addr;
    end else if (rps_ram_en) begin
      ram_en   = 1'b1;
      ram_addr = rps_ram_addr;
    end else if (out_ram_en) begin
      ram_en   = 1'b1;
      ram_addr = out_ram_addr;
    end else if (slice_ram_en) begin
      ram_en   = 1'b1;
      ram_addr = slice_ram_addr;
    end
  end

  assign mem_wr_start = ps_wr_start;
  assign mem_rd_start = top_mem_rd_start;
  assign mem_addr     = ps_wr_start ? ps_wr_addr : top_mem_addr;
  assign mem_words    = ps_wr_start ? ps_wr_words : top_mem_words;
  assign mem_ram_base = ps_wr_start ? ps_wr_ram_base : top_mem_ram_base;

  assign rps_in_slice = state_r != H_PS;
  assign rps_idx      = state_r == H_PS ? ps_rps_idx : slice_rps_idx;
  assign rps_max_dec  = state_r == H_PS ? ps_rps_max_dec : sps.max_dec_pic_buffering_minus1;

  always_comb begin
    state_nxt            = state_r;
    job_nxt              = job_r;
    killed_nxt           = killed_r;
    kill_pending_nxt     = kill_pending_r;
    misc_nxt             = misc_r;
    pic_started_nxt      = pic_started_r;
    vcl_seen_nxt         = vcl_seen_r;
    skipped_nxt          = skipped_r;
    conceal_mode_nxt     = conceal_mode_r;
    abandon_nxt          = abandon_r;
    drop_nxt             = drop_r;
    act_abort            = 1'b0;
    slot_busy_nxt        = slot_busy_r;
    slot_pic_nxt         = slot_pic_r;
    nal_type_nxt         = nal_type_r;
    tid_nxt              = tid_r;
    walk_start           = 1'b0;
    pic_poc_nxt          = pic_poc_r;
    pic_slot_nxt         = pic_slot_r;
    pic_slot_valid_nxt   = pic_slot_valid_r;
    pic_id_nxt           = pic_id_r;
    prev_segment_ts_nxt  = prev_segment_ts_r;
    pic_damaged_nxt      = pic_damaged_r || (mark && mark_id == pic_id_r);
    ids_alloc            = 1'b0;
    ids_drop             = 1'b0;
    ids_drop_mask        = dpb_release;
    ids_gather           = 1'b0;
    ids_retire           = 1'b0;
    pic_info_valid_nxt   = 1'b0;
    pic_info_nxt         = pic_info_r;
    conceal_valid_nxt    = conceal_valid_r;
    conceal_slot_nxt     = conceal_slot_r;
    err_valid_nxt        = 1'b0;
    err_nxt              = err_r;

    o_job_ready          = 1'b0;
    o_la_ready           = 1'b0;
    o_hring_ctl          = '0;
    o_hring_ctl.advance  = rd_advance;
    top_rd_valid         = 1'b0;
    top_rd_kind          = RD_U;
    top_rd_width         = 6'd1;
    rd_flush             = 1'b0;
    ps_start             = 1'b0;
    slice_start          = 1'b0;
    slice_act_done       = 1'b0;
    act_start            = 1'b0;
    act_pps_id           = rd_value[5:0];
    ps_abort             = 1'b0;
    state_load_start     = 1'b0;
    state_store_start    = 1'b0;
    dpb_rps_begin        = 1'b0;
    dpb_mark_all         = walk_mark_all;
    dpb_finish           = 1'b0;
    dpb_insert           = 1'b0;
    dpb_insert_entry     = '0;
    dpb_list_start       = 1'b0;
    seg_start            = 1'b0;
    out_pic_start        = 1'b0;
    out_slice_start      = 1'b0;
    out_end_start        = 1'b0;
    fail                 = 1'b0;
    fail_class           = ERR_SYNTAX_RANGE;

    // kills and completions
    if (i_kill_valid) begin
      if (state_r != H_IDLE && i_kill == job_r.job) begin
        killed_nxt = 1'b1;
      end else begin
        kill_pending_nxt[i_kill] = 1'b1;
      end
    end
    if (i_job_done_valid) begin
      slot_busy_nxt[i_job_done] = 1'b0;
    end

    // a stream never seen, or a new sequence, starts empty
    if (state_clear) begin
      misc_nxt           = '0;
      misc_nxt.first_pic = 1'b1;
    end

    case (state_r)
      H_IDLE: begin
        o_job_ready = !state_busy;
        if (i_job_valid && !state_busy) begin
          job_nxt          = i_job;
          killed_nxt       = kill_pending_r[i_job.job] || (i_kill_valid && i_kill == i_job.job);
          kill_pending_nxt[i_job.job] = 1'b0;
          pic_started_nxt  = 1'b0;
          vcl_seen_nxt     = 1'b0;
          skipped_nxt      = 1'b0;
          conceal_mode_nxt = 1'b0;
          abandon_nxt      = 1'b0;
          state_load_start = 1'b1;
          state_nxt        = H_JOB_LOAD;
        end
      end

      H_JOB_LOAD: begin
        if (state_misc_valid) begin
          misc_nxt = state_misc;
        end
        if (state_done) begin
          // a new sequence drops the stream's pictures and queues their numbers
          if (job_r.rec.flags[JOB_FLAG_NEW_SEQUENCE]) begin
            misc_nxt           = '0;
            misc_nxt.first_pic = 1'b1;
            dpb_mark_all       = 1'b1;
            ids_drop           = 1'b1;
            for (int s = 0; s < DPB_SIZE; s++) begin
              ids_drop_mask[s] = dpb_entries[s].valid;
            end
            state_nxt = H_JOB_RELEASE;
          end else begin
            state_nxt = H_NAL_WAIT;
          end
        end
      end
      H_JOB_RELEASE: begin
        if (!ids_busy) begin
          state_nxt = H_NAL_WAIT;
        end
      end

      H_NAL_WAIT: begin
        if (i_hring.valid) begin
          if (i_hring.job_end) begin
            state_nxt = H_JOB_END;
          end else if (killed_r || abandon_r) begin
            drop_nxt = 1'b1;
            if (i_hring.nal_type <= 6'd31) begin
              state_nxt = H_LA_POP;
              nal_type_nxt = i_hring.nal_type;
            end else begin
              state_nxt = H_NAL_DONE;
            end
          end else begin
            drop_nxt  = 1'b0;
            state_nxt = H_NAL_HDR;
          end
        end
      end

      // nal_unit_header( )
      H_NAL_HDR: begin
        top_rd_valid = 1'b1;
        top_rd_width = 6'd16;
        if (rd_done) begin
          nal_type_nxt = rd_value[14:9];
          tid_nxt      = rd_value[2:0] - 3'd1;
          if (rd_value[15] || rd_value[2:0] == 3'd0) begin
            fail     = 1'b1;
            drop_nxt = 1'b1;
          end else if (rd_value[8:3] != 6'd0) begin
            drop_nxt  = 1'b1;
            state_nxt = rd_value[14:9] <= 6'd31 ? H_LA_POP : H_NAL_DONE;
          end else begin
            case (rd_value[14:9])
              NAL_VPS, NAL_SPS, NAL_PPS: begin
                ps_start  = 1'b1;
                state_nxt = H_PS;
              end
              NAL_EOS: begin
                misc_nxt.first_pic = 1'b1;
                state_nxt          = H_NAL_DONE;
              end
              default: begin
                state_nxt = rd_value[14:9] <= 6'd31 ? H_LA_POP : H_NAL_DONE;
              end
            endcase
          end
        end
      end

      H_PS: begin
        if (ps_fail) begin
          fail       = 1'b1;
          fail_class = ps_fail_class;
        end
        if (ps_done) begin
          case (nal_type_r)
            NAL_VPS: misc_nxt.vps_valid[ps_id[3:0]] = ps_ok;
            NAL_SPS: misc_nxt.sps_valid[ps_id[3:0]] = ps_ok;
            default: misc_nxt.pps_valid[ps_id]      = ps_ok;
          endcase
          state_nxt = H_NAL_DONE;
        end
      end

      H_NAL_DONE: begin
        o_hring_ctl.done = 1'b1;
        rd_flush         = 1'b1;
        state_nxt        = H_NAL_GAP;
      end

      H_NAL_GAP: begin
        state_nxt = H_NAL_WAIT;
      end

      // one look-ahead record per VCL NAL unit
      H_LA_POP: begin
        if (i_la_valid) begin
          o_la_ready = !i_la.job_end;
          if (drop_r || killed_r || abandon_r || !nal_is_slice) begin
            state_nxt = H_NAL_DONE;
          end else begin
            vcl_seen_nxt = 1'b1;
            slice_start  = 1'b1;
            state_nxt    = H_SLICE;
          end
        end
      end

      // activation in its own unit, between the parts of the slice segment header
      H_ACT: begin
        if (act_fail) begin
          fail       = 1'b1;
          fail_class = act_fail_class;
        end else if (act_mem_abort) begin
          abandon_nxt = 1'b1;
          act_abort   = 1'b1;
        end else if (act_done) begin
          if (conceal_mode_r) begin
            state_nxt = H_CONCEAL;
          end else begin
            misc_nxt.active_valid = 1'b1;
            misc_nxt.active_sps   = pps.sps_id;
            misc_nxt.active_pps   = act_pps;
            misc_nxt.active_crc   = act_sps_crc;
            slice_act_done        = 1'b1;
            state_nxt             = H_SLICE;
          end
        end
      end

      // slice_segment_header( ) in its own parser, activation between its parts
      H_SLICE: begin
        if (slice_fail) begin
          fail       = 1'b1;
          fail_class = slice_fail_class;
        end else if (slice_skip) begin
          skipped_nxt = 1'b1;
          state_nxt   = H_NAL_DONE;
        end else if (slice_drop) begin
          state_nxt = H_NAL_DONE;
        end else if (slice_act_req) begin
          act_start = 1'b1;
          state_nxt = H_ACT;
        end else if (slice_done) begin
          dpb_rps_begin = sh.first;
          walk_start    = sh.first;
          state_nxt     = sh.first ? H_PIC_RPS : (sh.slice_type == SLICE_I || sh.dependent ? H_SEG : H_LIST);
        end
      end

      // new picture: POC, RPS against the DPB, marking
      H_PIC_RPS: begin
        if (walk_done) begin
          state_nxt = H_PIC_FINISH;
        end
        if (dpb_missing) begin
          err_valid_nxt     = 1'b1;
          err_nxt.err_class = ERR_REF_MISSING;
          err_nxt.detail    = dpb_missing_poc;
        end
      end
      H_PIC_FINISH: begin
        if (dpb_missing) begin
          err_valid_nxt     = 1'b1;
          err_nxt.err_class = ERR_REF_MISSING;
          err_nxt.detail    = dpb_missing_poc;
        end
        dpb_finish = 1'b1;
        state_nxt  = H_PIC_FINISH_WAIT;
      end
      H_PIC_FINISH_WAIT: begin
        if (dpb_finish_done) begin
          pic_poc_nxt        = conceal_mode_r ? pic_poc_r : sh.poc;
          pic_slot_nxt       = dpb_cur_slot;
          pic_slot_valid_nxt = !dpb_full;
          if (!conceal_mode_r) begin
            conceal_valid_nxt = dpb_conceal_valid;
            conceal_slot_nxt  = dpb_conceal_slot;
          end
          state_nxt = H_PIC_ALLOC;
        end
      end

      // picture number, then the numbers released by the marking, then up to 16 queued ones for the record
      H_PIC_ALLOC: begin
        if (ids_free_valid && !free_id_busy) begin
          ids_alloc       = 1'b1;
          ids_drop        = 1'b1;
          ids_gather      = 1'b1;
          pic_id_nxt      = ids_free_id;
          pic_damaged_nxt = 1'b0;
          state_nxt       = H_PIC_RELEASE;
        end
      end
      H_PIC_RELEASE: begin
        if (!ids_busy) begin
          state_nxt = H_PIC_INFO;
        end
      end

      H_PIC_INFO: begin
        pic_started_nxt    = 1'b1;
        pic_info_valid_nxt = 1'b1;
        pic_info_nxt       = '0;
        pic_info_nxt.job                          = job_r.job;
        pic_info_nxt.status                       = DONE_DECODED;
        pic_info_nxt.poc                          = pic_poc_r;
        pic_info_nxt.dpb_slot                     = pic_slot_r;
        pic_info_nxt.release_mask                 = dpb_release;
        pic_info_nxt.pic_output_flag              = conceal_mode_r ? 1'b1 : sh.output_flag;
        pic_info_nxt.irap                         = !conceal_mode_r && nal_is_irap;
        pic_info_nxt.no_output_of_prior_pics      = !conceal_mode_r && nal_is_irap && no_rasl &&
                                                    (nal_type_r == NAL_CRA || sh.no_output);
        pic_info_nxt.uses_damaged_ref             = conceal_mode_r || dpb_uses_damaged;
        pic_info_nxt.ref_jobs                     = conceal_mode_r ? '0 : dpb_ref_jobs;
        pic_info_nxt.conf_left                    = sps.conf_left;
        pic_info_nxt.conf_right                   = sps.conf_right;
        pic_info_nxt.conf_top                     = sps.conf_top;
        pic_info_nxt.conf_bottom                  = sps.conf_bottom;
        pic_info_nxt.max_num_reorder              = sps.max_num_reorder;
        pic_info_nxt.max_latency_increase_plus1   = sps.max_latency_increase_plus1;
        pic_info_nxt.max_dec_pic_buffering_minus1 = sps.max_dec_pic_buffering_minus1;
        if (!conceal_mode_r) begin
          if (tid_r == '0 && !nal_is_rasl && !(nal_type_r == NAL_RADL_N || nal_type_r == 6'd7) && !nal_is_slnr) begin
            misc_nxt.prev_tid0_poc = sh.poc;
          end
          if (nal_is_irap) begin
            misc_nxt.rasl_skip = no_rasl;
          end
          misc_nxt.first_pic = 1'b0;
        end
        slot_busy_nxt[job_r.job] = 1'b1;
        slot_pic_nxt[job_r.job]  = pic_id_r;
        if (pic_slot_valid_r) begin
          misc_nxt.last_valid = 1'b1;
          misc_nxt.last_slot  = pic_slot_r;
        end
        state_nxt = H_PIC_EMIT;
      end
      H_PIC_EMIT: begin
        if (!out_busy) begin
          out_pic_start = 1'b1;
          state_nxt     = H_PIC_EMIT_WAIT;
        end
      end
      H_PIC_EMIT_WAIT: begin
        if (out_done) begin
          state_nxt = conceal_mode_r ? H_END_EMIT : (sh.slice_type == SLICE_I ? H_SEG : H_LIST);
        end
      end

      H_LIST: begin
        dpb_list_start = 1'b1;
        state_nxt      = H_LIST_WAIT;
      end
      H_LIST_WAIT: begin
        if (dpb_list_done) begin
          state_nxt = H_SEG;
        end
      end

      // own and next segment addresses in tile scan
      H_SEG: begin
        seg_start = 1'b1;
        state_nxt = H_SEG_WAIT;
      end
      H_SEG_WAIT: begin
        if (seg_done) begin
          if (!sh.first && seg_ts <= prev_segment_ts_r) begin
            fail       = 1'b1;
            fail_class = ERR_SLICE_ORDER;
          end else begin
            prev_segment_ts_nxt = seg_ts;
            state_nxt           = H_SLICE_EMIT;
          end
        end
      end
      H_SLICE_EMIT: begin
        if (!out_busy) begin
          out_slice_start = 1'b1;
          state_nxt       = H_SLICE_EMIT_WAIT;
        end
      end
      H_SLICE_EMIT_WAIT: begin
        if (out_done) begin
          state_nxt = H_HANDOVER;
        end
      end
      H_HANDOVER: begin
        o_hring_ctl.handover = 1'b1;
        rd_flush             = 1'b1;
        state_nxt            = H_NAL_GAP;
      end

      // end of the job's data
      H_JOB_END: begin
        if (!pic_started_r && vcl_seen_r && !skipped_r && !killed_r && !abandon_r && misc_r.active_valid &&
            misc_r.pps_valid[misc_r.active_pps] && misc_r.sps_valid[misc_r.active_sps]) begin
          conceal_mode_nxt = 1'b1;
          act_start        = 1'b1;
          act_pps_id       = misc_r.active_pps;
          state_nxt        = H_ACT;
        end else if (pic_started_r) begin
          state_nxt = H_END_EMIT;
        end else begin
          pic_info_valid_nxt  = 1'b1;
          pic_info_nxt        = '0;
          pic_info_nxt.job    = job_r.job;
          pic_info_nxt.status = skipped_r ? DONE_SKIPPED : DONE_NO_PICTURE;
          state_nxt           = H_LA_END;
        end
      end
      // whole picture concealed from the last decoded picture
      H_CONCEAL: begin
        conceal_valid_nxt = misc_r.last_valid && dpb_entries[misc_r.last_slot].valid &&
                            dpb_entries[misc_r.last_slot].width == sps.width &&
                            dpb_entries[misc_r.last_slot].height == sps.height;
        conceal_slot_nxt  = misc_r.last_slot;
        pic_poc_nxt       = (misc_r.last_valid ? dpb_entries[misc_r.last_slot].poc : misc_r.prev_tid0_poc) + 32'd1;
        dpb_rps_begin     = 1'b1;
        state_nxt         = H_PIC_FINISH;
      end
      H_END_EMIT: begin
        if (!out_busy) begin
          out_end_start = 1'b1;
          state_nxt     = H_END_WAIT;
        end
      end
      H_END_WAIT: begin
        if (out_done) begin
          state_nxt = H_LA_END;
        end
      end
      H_LA_END: begin
        if (i_la_valid) begin
          o_la_ready = 1'b1;
          if (i_la.job_end) begin
            state_nxt = H_JOB_ACK;
          end
        end
      end
      H_JOB_ACK: begin
        o_hring_ctl.done = 1'b1;
        rd_flush         = 1'b1;
        if (pic_started_r && pic_slot_valid_r) begin
          dpb_insert                       = 1'b1;
          dpb_insert_entry.valid           = 1'b1;
          // a fault of nv_hdr damages the picture only through the CTUs it leaves to concealment, which its
          // completion reports
          dpb_insert_entry.damaged         = conceal_mode_r || pic_info_r.uses_damaged_ref || pic_damaged_r;
          dpb_insert_entry.job             = job_r.job;
          dpb_insert_entry.pic_id          = pic_id_r;
          dpb_insert_entry.poc             = pic_poc_r;
          dpb_insert_entry.pitch           = job_r.rec.pitch;
          dpb_insert_entry.ref_luma_base   = pic_param.ref_luma_base;
          dpb_insert_entry.ref_chroma_base = pic_param.ref_chroma_base;
          dpb_insert_entry.mf_base         = job_r.rec.mf_base;
          dpb_insert_entry.width           = sps.width;
          dpb_insert_entry.height          = sps.height;
        end else if (pic_started_r) begin
          // a picture without a DPB entry is never referenced, its number goes back at once
          ids_retire = 1'b1;
        end
        state_nxt = H_JOB_STORE;
      end
      H_JOB_STORE: begin
        state_store_start = 1'b1;
        state_nxt         = H_JOB_STORE_WAIT;
      end
      H_JOB_STORE_WAIT: begin
        if (state_done) begin
          state_nxt = H_IDLE;
        end
      end

      default: begin
        state_nxt = H_IDLE;
      end
    endcase

    // a reader fault or a failed element ends the NAL unit
    slice_abort = rd_trunc || rd_overflow || fail || act_abort;
    if (rd_trunc || rd_overflow || fail || act_abort) begin
      // a failed concealment of a lost header repeats a fault already recorded
      if (!act_abort && !conceal_mode_r) begin
        err_valid_nxt     = 1'b1;
        err_nxt.err_class = rd_trunc ? ERR_TRUNCATED : (fail ? fail_class : ERR_SYNTAX_RANGE);
        err_nxt.detail    = state_r == H_PS ? ps_fail_detail :
                            state_r == H_SLICE ? slice_fail_detail :
                            state_r == H_ACT ? act_fail_detail : 8'(state_r);
      end
      ps_abort = 1'b1;
      if (conceal_mode_r) begin
        conceal_mode_nxt    = 1'b0;
        pic_info_valid_nxt  = 1'b1;
        pic_info_nxt        = '0;
        pic_info_nxt.job    = job_r.job;
        pic_info_nxt.status = DONE_NO_PICTURE;
        state_nxt           = H_LA_END;
      end else if (state_r == H_NAL_HDR && rd_value[14:9] <= 6'd31) begin
        state_nxt = H_LA_POP;
      end else begin
        state_nxt = H_NAL_DONE;
      end
    end
    if (err_valid_nxt) begin
      err_nxt.job        = job_r.job;
      err_nxt.slice_addr = sh.slice_addr;
      err_nxt.ctb_addr   = sh.addr;
      err_nxt.nal_offset = i_hring.nal_offset;
      err_nxt.bit_offset = err_nxt.err_class == ERR_REF_MISSING ? rps_pos_r :
                           rd_valid ? i_hring.bit_pos : elem_pos_r;
    end
  end

  nv_hdr_bits u_bits (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_hring.valid && !i_hring.job_end),
    .i_window(i_hring.window),
    .i_avail(i_hring.avail),
    .i_nal_end(i_hring.nal_end),
    .i_flush(rd_flush),
    .i_req_valid(rd_valid),
    .i_kind(rd_kind),
    .i_width(rd_width),
    .o_done(rd_done),
    .o_value(rd_value),
    .o_trunc(rd_trunc),
    .o_overflow(rd_overflow),
    .o_advance(rd_advance),
    .o_tail_ok(rd_tail_ok),
    .o_tail_bad(rd_tail_bad)
  );

  nv_hdr_slice u_slice (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(slice_start),
    .i_abort(slice_abort),
    .i_nal_type(nal_type_r),
    .i_pic_started(pic_started_r),
    .i_pic_poc(pic_poc_r),
    .i_first_pic(misc_r.first_pic),
    .i_rasl_skip(misc_r.rasl_skip),
    .i_prev_tid0_poc(misc_r.prev_tid0_poc),
    .i_active_pps(misc_r.active_pps),
    .i_pps_valid(misc_r.pps_valid),
    .i_ctx(slice_ctx),
    .i_bit_pos(i_hring.bit_pos[2:0]),
    .o_act_req(slice_act_req),
    .i_act_done(slice_act_done),
    .o_done(slice_done),
    .o_skip(slice_skip),
    .o_drop(slice_drop),
    .o_fail(slice_fail),
    .o_fail_class(slice_fail_class),
    .o_fail_detail(slice_fail_detail),
    .o_hdr(sh),
    .o_rps_flag(slice_rps_flag),
    .o_rd_valid(slice_rd_valid),
    .o_rd_kind(slice_rd_kind),
    .o_rd_width(slice_rd_width),
    .i_rd_done(rd_done),
    .i_rd_value(rd_value),
    .o_rps_start(slice_rps_start),
    .o_rps_load(slice_rps_load),
    .o_rps_idx(slice_rps_idx),
    .i_rps_done(rps_done),
    .i_rps_fail(rps_fail),
    .i_rps_fail_detail(rps_fail_detail),
    .i_rps_num_neg(rps_num_neg),
    .i_rps_num_pos(rps_num_pos),
    .i_rps_used0(rps_used0),
    .i_rps_used1(rps_used1),
    .o_ram_en(slice_ram_en),
    .o_ram_addr(slice_ram_addr),
    .i_ram_rdata(ram_rdata),
    .o_weight_we(out_weight_we),
    .o_weight_index(out_weight_index),
    .o_weight(slice_weight),
    .o_entry_we(out_entry_we),
    .o_entry_index(out_entry_index),
    .o_entry(out_entry)
  );

  nv_hdr_ps #(
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
    .MAX_BIT_DEPTH(MAX_BIT_DEPTH)
  ) u_ps (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(ps_start),
    .i_nal_type(rd_value[14:9]),
    .i_abort(ps_abort),
    .i_context_base(job_r.context_base),
    .i_max_width(job_r.rec.max_width),
    .i_max_height(job_r.rec.max_height),
    .o_busy(ps_busy),
    .o_done(ps_done),
    .o_ok(ps_ok),
    .o_id(ps_id),
    .o_fail(ps_fail),
    .o_fail_class(ps_fail_class),
    .o_fail_detail(ps_fail_detail),
    .o_rd_valid(ps_rd_valid),
    .o_rd_kind(ps_rd_kind),
    .o_rd_width(ps_rd_width),
    .i_rd_done(rd_done),
    .i_rd_value(rd_value),
    .i_tail_ok(rd_tail_ok),
    .i_tail_bad(rd_tail_bad),
    .o_rps_start(ps_rps_start),
    .o_rps_idx(ps_rps_idx),
    .o_rps_max_dec_minus1(ps_rps_max_dec),
    .o_rps_commit(ps_rps_commit),
    .i_rps_done(rps_done),
    .i_rps_fail(rps_fail),
    .i_rps_fail_detail(rps_fail_detail),
    .i_rps_count_word(rps_count_word),
    .i_rps_delta_word(rps_delta_word),
    .o_ram_en(ps_ram_en),
    .o_ram_we(ps_ram_we),
    .o_ram_addr(ps_ram_addr),
    .o_ram_wdata(ps_ram_wdata),
    .i_ram_rdata(ram_rdata),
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
    .i_in_slice(rps_in_slice),
    .i_idx(rps_idx),
    .i_max_dec_minus1(rps_max_dec),
    .i_load_start(slice_rps_load),
    .i_commit(ps_rps_commit),
    .i_abort(ps_abort),
    .o_done(rps_done),
    .o_fail(rps_fail),
    .o_fail_detail(rps_fail_detail),
    .o_busy(rps_busy),
    .o_rd_valid(rps_rd_valid),
    .o_rd_kind(rps_rd_kind),
    .o_rd_width(rps_rd_width),
    .i_rd_done(rd_done),
    .i_rd_value(rd_value),
    .o_ram_en(rps_ram_en),
    .o_ram_addr(rps_ram_addr),
    .i_ram_rdata(ram_rdata),
    .o_num_neg(rps_num_neg),
    .o_num_pos(rps_num_pos),
    .o_used_s0(rps_used0),
    .o_used_s1(rps_used1),
    .o_s0(rps_s0),
    .o_s1(rps_s1),
    .o_count_word(rps_count_word),
    .o_delta_word(rps_delta_word)
  );

  nv_hdr_mem u_mem (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_wr_start(mem_wr_start),
    .i_rd_start(mem_rd_start),
    .i_job(job_r.job),
    .i_addr(mem_addr),
    .i_words(mem_words),
    .i_ram_base(mem_ram_base),
    .o_busy(mem_busy),
    .o_done(mem_done),
    .o_error(mem_error),
    .o_beat_valid(mem_beat_valid),
    .o_beat_index(mem_beat_index),
    .o_beat_data(mem_beat_data),
    .o_ram_en(mem_ram_en),
    .o_ram_we(mem_ram_we),
    .o_ram_addr(mem_ram_addr),
    .o_ram_wdata(mem_ram_wdata),
    .i_ram_rdata(ram_rdata),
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
    .o_rdata(ram_rdata)
  );

  nv_hdr_state #(
    .NUM_STREAMS(NUM_STREAMS)
  ) u_state (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_load_start(state_load_start),
    .i_store_start(state_store_start),
    .i_stream(state_load_start ? i_job.rec.stream : job_r.rec.stream),
    .i_fresh(i_job.rec.flags[JOB_FLAG_NEW_SEQUENCE]),
    .i_misc(misc_r),
    .i_entries(dpb_entries),
    .o_busy(state_busy),
    .o_done(state_done),
    .o_clear(state_clear),
    .o_misc_valid(state_misc_valid),
    .o_misc(state_misc),
    .o_entry_valid(state_entry_valid),
    .o_entry_slot(state_entry_slot),
    .o_entry(state_entry)
  );

  nv_hdr_rps u_walk (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(walk_start),
    .i_mark_all(nal_is_irap && no_rasl),
    .i_idr(nal_is_idr),
    .i_poc(sh.poc),
    .i_lsb_mask(lsb_mask),
    .i_lt_total(sh.lt_total),
    .i_lt_poc(sh.lt_poc),
    .i_lt_used(sh.lt_used),
    .i_lt_msb(sh.lt_msb),
    .i_num_neg(rps_num_neg),
    .i_num_pos(rps_num_pos),
    .i_used0(rps_used0),
    .i_used1(rps_used1),
    .i_s0(rps_s0),
    .i_s1(rps_s1),
    .o_mark_all(walk_mark_all),
    .o_valid(dpb_rps_valid),
    .o_kind(dpb_rps_kind),
    .o_poc(dpb_rps_poc),
    .o_lsb_only(dpb_rps_lsb_only),
    .o_done(walk_done)
  );

  nv_hdr_dpb u_dpb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(state_clear),
    .i_load_valid(state_entry_valid),
    .i_load_slot(state_entry_slot),
    .i_load_entry(load_entry),
    .o_entries(dpb_entries),
    .i_rps_begin(dpb_rps_begin),
    .i_keep_all(conceal_mode_r),
    .i_mark_all_unused(dpb_mark_all),
    .i_rps_valid(dpb_rps_valid),
    .i_rps_kind(dpb_rps_kind),
    .i_rps_poc(dpb_rps_poc),
    .i_rps_lsb_only(dpb_rps_lsb_only),
    .i_lsb_mask(lsb_mask),
    .i_cur_poc(sh.poc),
    .i_cur_width(sps.width),
    .i_cur_height(sps.height),
    .o_missing(dpb_missing),
    .o_missing_poc(dpb_missing_poc),
    .i_in_flight(dpb_in_flight),
    .o_ref_jobs(dpb_ref_jobs),
    .i_finish(dpb_finish),
    .o_finish_done(dpb_finish_done),
    .o_cur_slot(dpb_cur_slot),
    .o_dpb_full(dpb_full),
    .o_release_mask(dpb_release),
    .o_conceal_valid(dpb_conceal_valid),
    .o_conceal_slot(dpb_conceal_slot),
    .o_uses_damaged(dpb_uses_damaged),
    .i_insert(dpb_insert),
    .i_insert_slot(pic_slot_r),
    .i_insert_entry(dpb_insert_entry),
    .i_mark(mark),
    .i_mark_id(mark_id),
    .i_list_start(dpb_list_start),
    .i_num_l0(sh.num_l0),
    .i_num_l1(sh.slice_type == SLICE_B ? sh.num_l1 : 5'd0),
    .i_mod_l0(sh.mod_l0),
    .i_mod_l1(sh.mod_l1),
    .i_entry_l0(sh.entry_l0),
    .i_entry_l1(sh.entry_l1),
    .o_list_done(dpb_list_done),
    .o_list0(dpb_list0),
    .o_list1(dpb_list1),
    .o_num_curr(dpb_num_curr)
  );

  nv_hdr_act u_act (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(act_start),
    .i_pps_id(act_pps_id),
    .i_conceal(conceal_mode_r),
    .i_irap(nal_is_irap),
    .i_stream(job_r.rec.stream),
    .i_context_base(job_r.context_base),
    .i_max_width(job_r.rec.max_width),
    .i_max_height(job_r.rec.max_height),
    .i_sps_valid(misc_r.sps_valid),
    .i_active_valid(misc_r.active_valid),
    .i_active_sps(misc_r.active_sps),
    .i_active_crc(misc_r.active_crc),
    .i_job_start(state_load_start),
    .i_job_stream(i_job.rec.stream),
    .i_new_sequence(i_job.rec.flags[JOB_FLAG_NEW_SEQUENCE]),
    .i_ps_done(ps_done),
    .i_ps_nal_type(nal_type_r),
    .i_ps_id(ps_id),
    .o_mem_rd_start(top_mem_rd_start),
    .o_mem_addr(top_mem_addr),
    .o_mem_words(top_mem_words),
    .o_mem_ram_base(top_mem_ram_base),
    .i_mem_beat_valid(mem_beat_valid),
    .i_mem_beat_index(mem_beat_index),
    .i_mem_beat_data(mem_beat_data),
    .i_mem_done(mem_done),
    .i_mem_error(mem_error),
    .o_tiles_start(conv_tiles_start),
    .i_conv_busy(conv_busy),
    .i_conv_done(conv_done),
    .i_tiles_ok(conv_tiles_ok),
    .o_done(act_done),
    .o_fail(act_fail),
    .o_fail_class(act_fail_class),
    .o_fail_detail(act_fail_detail),
    .o_abort(act_mem_abort),
    .o_pps_id(act_pps),
    .o_sps(sps),
    .o_sps_crc(act_sps_crc),
    .o_pps(pps),
    .o_col_w(col_w),
    .o_row_h(row_h)
  );

  nv_hdr_ids #(
    .PIC_IDS(PIC_IDS)
  ) u_ids (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_free_valid(ids_free_valid),
    .o_free_id(ids_free_id),
    .i_alloc(ids_alloc),
    .i_release(i_release),
    .i_drop(ids_drop),
    .i_drop_mask(ids_drop_mask),
    .i_entry_ids(ids_entry_ids),
    .i_gather(ids_gather),
    .i_retire(ids_retire),
    .i_retire_id(pic_id_r),
    .o_busy(ids_busy),
    .o_release_valid(ids_release_valid),
    .o_release_id(ids_release_id),
    .i_mark(mark),
    .i_mark_id(mark_id),
    .i_lookup_id(state_entry.pic_id),
    .o_lookup_damaged(ids_load_damaged)
  );

  nv_hdr_seg u_seg (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(seg_start),
    .i_addr_rs(sh.addr),
    .i_size_ctbs(sps.size_ctbs),
    .i_addr_bits(sps.addr_bits),
    .i_dependent_slices(pps.dependent_slices),
    .i_la_valid(i_la_valid),
    .i_la(i_la),
    .o_conv_start(conv_start),
    .o_conv_addr_rs(conv_addr_rs),
    .i_conv_addr_ts(conv_addr_ts),
    .i_conv_busy(conv_busy),
    .i_conv_done(conv_done),
    .o_done(seg_done),
    .o_segment_ts(seg_ts),
    .o_end_ts(end_ts)
  );

  nv_hdr_conv u_conv (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_tiles_start(conv_tiles_start),
    .i_width_ctbs(sps.width_ctbs),
    .i_height_ctbs(sps.height_ctbs),
    .i_tiles_enabled(pps.tiles_enabled),
    .i_uniform(pps.uniform_spacing),
    .i_cols_minus1(pps.num_tile_cols_minus1),
    .i_rows_minus1(pps.num_tile_rows_minus1),
    .i_col_width_minus1(col_w),
    .i_row_height_minus1(row_h),
    .o_tiles_ok(conv_tiles_ok),
    .o_col_start(conv_col_start),
    .o_row_start(conv_row_start),
    .i_conv_start(conv_start),
    .i_addr_rs(conv_addr_rs),
    .o_addr_ts(conv_addr_ts),
    .o_busy(conv_busy),
    .o_done(conv_done)
  );

  nv_hdr_out u_out (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_pic_start(out_pic_start),
    .i_scaling(sps.scaling_list_enabled),
    .i_scaling_base(pps.scaling_list_present ? PS_RAM_AW'(PS_RAM_PPS + PPS_W_SCALING)
                                               : PS_RAM_AW'(PS_RAM_SPS + SPS_W_SCALING)),
    .i_pic_param(pic_param),
    .i_slice_start(out_slice_start),
    .i_slice_param(slice_param),
    .i_end_start(out_end_start),
    .o_busy(out_busy),
    .o_done(out_done),
    .i_weight_we(out_weight_we),
    .i_weight_index(out_weight_index),
    .i_weight(slice_weight),
    .i_entry_we(out_entry_we),
    .i_entry_index(out_entry_index),
    .i_entry(out_entry),
    .o_ram_en(out_ram_en),
    .o_ram_addr(out_ram_addr),
    .i_ram_rdata(ram_rdata),
    .o_valid(o_slice_valid),
    .i_ready(i_slice_ready),
    .o_rec(o_slice)
  );

  assign o_pic_info_valid = pic_info_valid_r;
  assign o_pic_info       = pic_info_r;
  assign o_err_valid      = err_valid_r;
  assign o_err            = err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r            <= H_IDLE;
      killed_r           <= 1'b0;
      kill_pending_r     <= '0;
      misc_r             <= '0;
      pic_started_r      <= 1'b0;
      vcl_seen_r         <= 1'b0;
      skipped_r          <= 1'b0;
      conceal_mode_r     <= 1'b0;
      abandon_r          <= 1'b0;
      drop_r             <= 1'b0;
      slot_busy_r        <= '0;
      pic_info_valid_r   <= 1'b0;
      err_valid_r        <= 1'b0;
      pic_slot_valid_r   <= 1'b0;
      pic_damaged_r      <= 1'b0;
      conceal_valid_r    <= 1'b0;
    end else begin
      state_r            <= state_nxt;
      killed_r           <= killed_nxt;
      kill_pending_r     <= kill_pending_nxt;
      misc_r             <= misc_nxt;
      pic_started_r      <= pic_started_nxt;
      vcl_seen_r         <= vcl_seen_nxt;
      skipped_r          <= skipped_nxt;
      conceal_mode_r     <= conceal_mode_nxt;
      abandon_r          <= abandon_nxt;
      drop_r             <= drop_nxt;
      slot_busy_r        <= slot_busy_nxt;
      pic_info_valid_r   <= pic_info_valid_nxt;
      err_valid_r        <= err_valid_nxt;
      pic_slot_valid_r   <= pic_slot_valid_nxt;
      pic_damaged_r      <= pic_damaged_nxt;
      conceal_valid_r    <= conceal_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    job_r             <= job_nxt;
    prev_segment_ts_r <= prev_segment_ts_nxt;
    slot_pic_r        <= slot_pic_nxt;
    pic_id_r          <= pic_id_nxt;
    nal_type_r        <= nal_type_nxt;
    tid_r             <= tid_nxt;
    pic_poc_r         <= pic_poc_nxt;
    pic_slot_r        <= pic_slot_nxt;
    pic_info_r        <= pic_info_nxt;
    conceal_slot_r    <= conceal_slot_nxt;
    err_r             <= err_nxt;
    if (rd_done) begin
      elem_pos_r <= i_hring.bit_pos;
    end
    if (slice_rps_flag) begin
      rps_pos_r <= i_hring.bit_pos;
    end
  end

`ifndef SYNTHESIS
  function automatic logic held_by_dpb(input pic_id_t id);
    for (int s = 0; s < DPB_SIZE; s++) begin
      if (dpb_entries[s].valid && dpb_entries[s].pic_id == id) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic releases_held();
    for (int r = 0; r < DPB_SIZE; r++) begin
      if (ids_release_valid[r] && held_by_dpb(ids_release_id[r])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  property p_one_reader;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0({top_rd_valid, ps_rd_valid, rps_rd_valid, slice_rd_valid});
  endproperty
  assert property (p_one_reader);

  property p_one_ram_user;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0({mem_ram_en, ps_ram_en, rps_ram_en, out_ram_en, slice_ram_en});
  endproperty
  assert property (p_one_ram_user);

  property p_slice_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_slice_valid && !i_slice_ready) |=> $stable(o_slice);
  endproperty
  assert property (p_slice_stable);

  property p_handover_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) o_hring_ctl.handover |-> i_hring.bit_pos[2:0] == 3'd0;
  endproperty
  assert property (p_handover_aligned);

  property p_advance_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) o_hring_ctl.advance <= i_hring.avail;
  endproperty
  assert property (p_advance_bounded);

  property p_mem_idle_at_start;
    @(posedge i_clk) disable iff (!i_rst_n) (mem_wr_start || mem_rd_start) |-> !mem_busy;
  endproperty
  assert property (p_mem_idle_at_start);

  property p_la_matches_ring;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == H_LA_POP && i_la_valid && !i_la.job_end && !drop_r) |->
      (i_la.nal_offset == i_hring.nal_offset && i_la.job == i_hring.job);
  endproperty
  assert property (p_la_matches_ring);

  property p_ps_parser_idle;
    @(posedge i_clk) disable iff (!i_rst_n) ps_busy |-> state_r == H_PS;
  endproperty
  assert property (p_ps_parser_idle);

  property p_rps_parser_idle;
    @(posedge i_clk) disable iff (!i_rst_n) rps_busy |-> (state_r == H_PS || state_r == H_SLICE);
  endproperty
  assert property (p_rps_parser_idle);

  property p_slice_pps_active;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == H_SLICE && slice_done) |-> sh.pps_id == misc_r.active_pps;
  endproperty
  assert property (p_slice_pps_active);

  property p_curr_count_agrees;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == H_LIST && sh.first) |-> dpb_num_curr == sh.num_curr;
  endproperty
  assert property (p_curr_count_agrees);

  // the ring reports the header fields and at most one removed byte per two RBSP bytes
  property p_ring_header_agrees;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == H_NAL_HDR && rd_done) |-> (rd_value[2:0] == i_hring.temporal_id_plus1 &&
                                             rd_value[14:9] == i_hring.nal_type);
  endproperty
  assert property (p_ring_header_agrees);

  property p_ring_removed_bounded;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_hring.valid && !i_hring.job_end) |-> i_hring.removed <= (i_hring.bit_pos >> 4) + 32'd1;
  endproperty
  assert property (p_ring_removed_bounded);

  property p_release_not_referenced;
    @(posedge i_clk) disable iff (!i_rst_n)
      state_r == H_PIC_INFO |-> !releases_held();
  endproperty
  assert property (p_release_not_referenced);

  property p_alloc_only_at_start;
    @(posedge i_clk) disable iff (!i_rst_n) ids_alloc |-> state_r == H_PIC_ALLOC;
  endproperty
  assert property (p_alloc_only_at_start);

  property p_context_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) (i_job_valid && o_job_ready) |-> i_job.context_base[11:0] == '0;
  endproperty
  assert property (p_context_aligned);
`endif

endmodule
