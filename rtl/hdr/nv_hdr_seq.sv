module nv_hdr_seq
  import nv_pkg::*;
  import nv_hdr_pkg::*;
(
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic                        i_segment,
  input  logic                        i_conceal,
  input  logic                        i_end,
  input  logic                        i_store,
  input  logic                        i_drop_all,
  input  logic                        i_no_picture,
  input  logic                        i_skipped,
  input  logic                        i_conceal_mode,
  /* verilator lint_off UNUSEDSIGNAL */
  input  job_start_t                  i_job,
  /* verilator lint_on UNUSEDSIGNAL */
  input  stream_misc_t                i_misc,
  input  logic [5:0]                  i_nal_type,
  input  logic                        i_nal_is_irap,
  input  logic                        i_no_rasl,
  input  logic [2:0]                  i_tid,
  /* verilator lint_off UNUSEDSIGNAL */
  input  slice_hdr_t                  i_sh,
  input  sps_rec_t                    i_sps,
  input  pic_param_t                  i_pic_param,
  /* verilator lint_on UNUSEDSIGNAL */
  input  nv_pkg::job_t                i_job_done,
  input  logic                        i_job_done_valid,
  input  dpb_entry_t [DPB_SIZE-1:0]   i_dpb_entries,
  input  logic                        i_walk_done,
  input  logic                        i_dpb_missing,
  input  logic                        i_dpb_finish_done,
  input  slot_t                       i_dpb_cur_slot,
  input  logic                        i_dpb_full,
  input  logic                        i_dpb_conceal_valid,
  input  slot_t                       i_dpb_conceal_slot,
  input  logic [DPB_SIZE-1:0]         i_dpb_release,
  input  logic                        i_dpb_uses_damaged,
  input  logic [MAX_JOBS-1:0]         i_dpb_ref_jobs,
  input  logic                        i_dpb_list_done,
  input  logic [4:0]                  i_dpb_num_curr,
  input  logic                        i_ids_free_valid,
  input  pic_id_t                     i_ids_free_id,
  input  logic                        i_free_id_busy,
  input  logic                        i_ids_busy,
  input  logic [DPB_SIZE-1:0]         i_ids_release_valid,
  input  pic_id_t [DPB_SIZE-1:0]      i_ids_release_id,
  input  logic                        i_mark,
  input  pic_id_t                     i_mark_id,
  input  logic                        i_seg_done,
  input  ctb_addr_t                   i_seg_ts,
  input  logic                        i_out_busy,
  input  logic                        i_out_done,
  output logic                        o_done,
  output logic                        o_order_fail,
  // the collocated picture differs from that of the picture's first P or B segment with TMVP
  output logic                        o_col_fail,
  input  ref_entry_t [MAX_REFS-1:0]   i_list0,
  input  ref_entry_t [MAX_REFS-1:0]   i_list1,
  output logic                        o_ref_missing,
  // a BLA or CRA picture's RPS has an entry used by the picture
  output logic                        o_bla_cra_refs,
  output logic                        o_started,
  output stream_misc_t                o_misc,
  output logic                        o_walk_start,
  output logic                        o_dpb_rps_begin,
  output logic                        o_dpb_finish,
  output logic                        o_dpb_list_start,
  output logic                        o_dpb_insert,
  output dpb_entry_t                  o_dpb_insert_entry,
  output logic                        o_ids_alloc,
  output logic                        o_ids_drop,
  output logic [DPB_SIZE-1:0]         o_ids_drop_mask,
  output logic                        o_ids_gather,
  output logic                        o_ids_retire,
  output logic                        o_seg_start,
  output logic                        o_out_pic_start,
  output logic                        o_out_slice_start,
  output logic                        o_out_end_start,
  output pic_id_t                     o_pic_id,
  output poc_t                        o_pic_poc,
  output slot_t                       o_pic_slot,
  output logic                        o_conceal_valid,
  output slot_t                       o_conceal_slot,
  output logic [MAX_JOBS-1:0]         o_slot_busy,
  output pic_id_t [MAX_JOBS-1:0]      o_slot_pic,
  output nv_pkg::pic_info_t           o_pic_info,
  output logic                        o_pic_info_valid
);

  localparam logic [5:0] NAL_RADL_N = 6'd6;
  localparam logic [5:0] NAL_RADL_R = 6'd7;
  localparam logic [5:0] NAL_RASL_N = 6'd8;
  localparam logic [5:0] NAL_RASL_R = 6'd9;
  localparam logic [5:0] NAL_BLA_LP = 6'd16;
  localparam logic [5:0] NAL_BLA_N  = 6'd18;
  localparam logic [5:0] NAL_CRA    = 6'd21;

  typedef enum logic [4:0] {
    S_IDLE,
    S_CONCEAL,
    S_RPS,
    S_FINISH,
    S_FINISH_WAIT,
    S_ALLOC,
    S_RELEASE,
    S_INFO,
    S_EMIT,
    S_EMIT_WAIT,
    S_LIST,
    S_LIST_WAIT,
    S_SEG,
    S_SEG_WAIT,
    S_SLICE_EMIT,
    S_SLICE_EMIT_WAIT,
    S_END_EMIT,
    S_END_WAIT
  } seq_state_e;

  seq_state_e              state_r;
  seq_state_e              state_nxt;
  logic                    conceal_valid_nxt;
  slot_t                   conceal_slot_nxt;
  pic_info_t               info_nxt;
  pic_info_t               info_r;
  logic                    info_valid_nxt;
  logic                    info_valid_r;
  logic                    nal_is_rasl;
  logic                    nal_is_slnr;
  logic                    nal_is_bla_cra;
  logic                    pic_damaged_nxt;
  logic                    pic_damaged_r;
  pic_id_t                 pic_id_nxt;
  poc_t                    pic_poc_nxt;
  logic [2:0]              pic_tid_r;
  ref_entry_t              col_r;
  ref_entry_t              col_nxt;
  logic                    col_check_r;
  logic                    col_check_nxt;
  ref_entry_t              pic_col_r;
  ref_entry_t              pic_col_nxt;
  logic                    pic_col_valid_r;
  logic                    pic_col_valid_nxt;
  logic [2:0]              pic_tid_nxt;
  slot_t                   pic_slot_nxt;
  logic                    pic_slot_valid_nxt;
  logic                    pic_slot_valid_r;
  ctb_addr_t               prev_segment_ts_nxt;
  ctb_addr_t               prev_segment_ts_r;
  logic [MAX_JOBS-1:0]     slot_busy_nxt;
  pic_id_t [MAX_JOBS-1:0]  slot_pic_nxt;

  assign nal_is_rasl = i_nal_type == NAL_RASL_N || i_nal_type == NAL_RASL_R;
  assign nal_is_slnr = i_nal_type <= 6'd14 && !i_nal_type[0];
  // an IDR picture is left out, since its set is not parsed and the count holds an earlier picture's
  assign nal_is_bla_cra = (i_nal_type >= NAL_BLA_LP && i_nal_type <= NAL_BLA_N) || i_nal_type == NAL_CRA;

  always_comb begin
    state_nxt           = state_r;
    conceal_valid_nxt   = o_conceal_valid;
    conceal_slot_nxt    = o_conceal_slot;
    info_nxt            = info_r;
    info_valid_nxt      = 1'b0;
    pic_damaged_nxt     = pic_damaged_r || (i_mark && i_mark_id == o_pic_id);
    pic_id_nxt          = o_pic_id;
    pic_poc_nxt         = o_pic_poc;
    pic_tid_nxt         = pic_tid_r;
    pic_slot_nxt        = o_pic_slot;
    pic_slot_valid_nxt  = pic_slot_valid_r;
    prev_segment_ts_nxt = prev_segment_ts_r;
    slot_busy_nxt       = o_slot_busy;
    slot_pic_nxt        = o_slot_pic;

    o_done             = 1'b0;
    o_order_fail       = 1'b0;
    o_col_fail         = 1'b0;
    col_nxt            = col_r;
    col_check_nxt      = col_check_r;
    pic_col_nxt        = pic_col_r;
    pic_col_valid_nxt  = pic_col_valid_r;
    o_ref_missing      = 1'b0;
    o_bla_cra_refs     = 1'b0;
    o_started          = 1'b0;
    o_misc             = i_misc;
    o_walk_start       = 1'b0;
    o_dpb_rps_begin    = 1'b0;
    o_dpb_finish       = 1'b0;
    o_dpb_list_start   = 1'b0;
    o_dpb_insert       = 1'b0;
    o_dpb_insert_entry = '0;
    o_ids_alloc        = 1'b0;
    o_ids_drop         = i_drop_all;
    o_ids_drop_mask    = i_dpb_release;
    o_ids_gather       = 1'b0;
    o_ids_retire       = 1'b0;
    o_seg_start        = 1'b0;
    o_out_pic_start    = 1'b0;
    o_out_slice_start  = 1'b0;
    o_out_end_start    = 1'b0;

    // completions
    if (i_job_done_valid) begin
      slot_busy_nxt[i_job_done] = 1'b0;
    end

    // a new sequence queues the numbers of every picture of the stream
    if (i_drop_all) begin
      for (int s = 0; s < DPB_SIZE; s++) begin
        o_ids_drop_mask[s] = i_dpb_entries[s].valid && !i_dpb_entries[s].generated;
      end
    end

    // pictures that end their job without a picture
    if (i_no_picture) begin
      info_valid_nxt = 1'b1;
      info_nxt       = '0;
      info_nxt.job   = i_job.job;
      info_nxt.status = i_skipped ? DONE_SKIPPED : DONE_NO_PICTURE;
    end

    // the new picture enters the DPB at the end of its job
    if (i_store) begin
      if (pic_slot_valid_r) begin
        o_dpb_insert                       = 1'b1;
        o_dpb_insert_entry.valid           = 1'b1;
        // a fault of nv_hdr damages the picture only through the CTUs it leaves to concealment, which its
        // completion reports
        o_dpb_insert_entry.damaged         = i_conceal_mode || info_r.uses_damaged_ref || pic_damaged_r;
        o_dpb_insert_entry.job             = i_job.job;
        o_dpb_insert_entry.pic_id          = o_pic_id;
        o_dpb_insert_entry.poc             = o_pic_poc;
        o_dpb_insert_entry.pitch           = i_job.rec.pitch;
        o_dpb_insert_entry.ref_luma_base   = i_pic_param.ref_luma_base;
        o_dpb_insert_entry.ref_chroma_base = i_pic_param.ref_chroma_base;
        o_dpb_insert_entry.mf_base         = i_job.rec.mf_base;
        o_dpb_insert_entry.width           = i_sps.width;
        o_dpb_insert_entry.height          = i_sps.height;
        o_dpb_insert_entry.tid             = pic_tid_r;
        o_dpb_insert_entry.concealed       = i_conceal_mode;
      end else begin
        // a picture without a DPB entry is never referenced, its number goes back at once
        o_ids_retire = 1'b1;
      end
    end

    case (state_r)
      S_IDLE: begin
        if (i_segment) begin
          o_dpb_rps_begin = i_sh.first;
          if (i_sh.first) begin
            pic_col_valid_nxt = 1'b0;
          end
          // current reference of a BLA or CRA picture, recorded only
          o_bla_cra_refs  = i_sh.first && nal_is_bla_cra && i_sh.num_curr != '0;
          o_walk_start    = i_sh.first;
          state_nxt       = i_sh.first ? S_RPS : (i_sh.slice_type == SLICE_I || i_sh.dependent ? S_SEG : S_LIST);
        end else if (i_conceal) begin
          state_nxt = S_CONCEAL;
        end else if (i_end) begin
          state_nxt = S_END_EMIT;
        end
      end

      // whole picture concealed from the last decoded picture
      S_CONCEAL: begin
        conceal_valid_nxt = i_misc.last_valid && i_dpb_entries[i_misc.last_slot].valid &&
                            i_dpb_entries[i_misc.last_slot].width == i_sps.width &&
                            i_dpb_entries[i_misc.last_slot].height == i_sps.height;
        conceal_slot_nxt  = i_misc.last_slot;
        pic_poc_nxt       = (i_misc.last_valid ? i_dpb_entries[i_misc.last_slot].poc : i_misc.prev_tid0_poc) + 32'd1;
        o_dpb_rps_begin   = 1'b1;
        state_nxt         = S_FINISH;
      end

      // new picture: POC, RPS against the DPB, marking
      S_RPS: begin
        o_ref_missing = i_dpb_missing;
        if (i_walk_done) begin
          state_nxt = S_FINISH;
        end
      end
      S_FINISH: begin
        o_ref_missing = i_dpb_missing;
        o_dpb_finish  = 1'b1;
        state_nxt     = S_FINISH_WAIT;
      end
      S_FINISH_WAIT: begin
        if (i_dpb_finish_done) begin
          pic_poc_nxt        = i_conceal_mode ? o_pic_poc : i_sh.poc;
          pic_tid_nxt        = i_conceal_mode ? 3'd0 : i_sh.tid;
          pic_slot_nxt       = i_dpb_cur_slot;
          pic_slot_valid_nxt = !i_dpb_full;
          if (!i_conceal_mode) begin
            conceal_valid_nxt = i_dpb_conceal_valid;
            conceal_slot_nxt  = i_dpb_conceal_slot;
          end
          state_nxt = S_ALLOC;
        end
      end

      // picture number, then the numbers released by the marking, then up to 16 queued ones for the record
      S_ALLOC: begin
        if (i_ids_free_valid && !i_free_id_busy) begin
          o_ids_alloc     = 1'b1;
          o_ids_drop      = 1'b1;
          o_ids_gather    = 1'b1;
          pic_id_nxt      = i_ids_free_id;
          pic_damaged_nxt = 1'b0;
          state_nxt       = S_RELEASE;
        end
      end
      S_RELEASE: begin
        if (!i_ids_busy) begin
          state_nxt = S_INFO;
        end
      end

      S_INFO: begin
        o_started      = 1'b1;
        info_valid_nxt = 1'b1;
        info_nxt       = '0;
        info_nxt.job                          = i_job.job;
        info_nxt.status                       = DONE_DECODED;
        info_nxt.poc                          = o_pic_poc;
        // a picture that found no free slot names none, so no completion names a slot of a held picture
        info_nxt.dpb_slot                     = pic_slot_valid_r ? o_pic_slot : '0;
        info_nxt.not_stored                   = !pic_slot_valid_r;
        info_nxt.release_mask                 = i_dpb_release;
        info_nxt.pic_output_flag              = i_conceal_mode ? 1'b1 : i_sh.output_flag;
        info_nxt.irap                         = !i_conceal_mode && i_nal_is_irap;
        info_nxt.no_output_of_prior_pics      = !i_conceal_mode && i_nal_is_irap && i_no_rasl &&
                                                (i_nal_type == NAL_CRA || i_sh.no_output);
        info_nxt.uses_damaged_ref             = i_conceal_mode;
        info_nxt.conf_left                    = i_sps.conf_left;
        info_nxt.conf_right                   = i_sps.conf_right;
        info_nxt.conf_top                     = i_sps.conf_top;
        info_nxt.conf_bottom                  = i_sps.conf_bottom;
        info_nxt.max_num_reorder              = i_sps.max_num_reorder;
        info_nxt.max_latency_increase_plus1   = i_sps.max_latency_increase_plus1;
        info_nxt.max_dec_pic_buffering_minus1 = i_sps.max_dec_pic_buffering_minus1;
        if (!i_conceal_mode) begin
          if (i_tid == '0 && !nal_is_rasl && !(i_nal_type == NAL_RADL_N || i_nal_type == NAL_RADL_R) &&
              !nal_is_slnr) begin
            o_misc.prev_tid0_poc = i_sh.poc;
          end
          if (i_nal_is_irap) begin
            o_misc.rasl_skip  = i_no_rasl;
            o_misc.irap_valid = 1'b1;
            o_misc.irap_poc   = i_sh.poc;
          end
          o_misc.first_pic = 1'b0;
        end
        slot_busy_nxt[i_job.job] = 1'b1;
        slot_pic_nxt[i_job.job]  = o_pic_id;
        if (pic_slot_valid_r) begin
          o_misc.last_valid = 1'b1;
          o_misc.last_slot  = o_pic_slot;
        end
        state_nxt = S_EMIT;
      end
      S_EMIT: begin
        if (!i_out_busy) begin
          o_out_pic_start = 1'b1;
          state_nxt       = S_EMIT_WAIT;
        end
      end
      S_EMIT_WAIT: begin
        if (i_out_done) begin
          state_nxt = i_conceal_mode ? S_END_EMIT : (i_sh.slice_type == SLICE_I ? S_SEG : S_LIST);
        end
      end

      S_LIST: begin
        o_dpb_list_start = 1'b1;
        state_nxt        = S_LIST_WAIT;
      end
      S_LIST_WAIT: begin
        if (i_dpb_list_done) begin
          state_nxt = S_SEG;
        end
      end

      // own and next segment addresses in tile scan
      // the collocated picture is taken from the lists here and compared once the addresses are known
      S_SEG: begin
        col_nxt       = i_sh.lists.col_l0 ? i_list0[i_sh.lists.col_idx] : i_list1[i_sh.lists.col_idx];
        col_check_nxt = i_sh.tmvp && i_sh.slice_type != SLICE_I;
        o_seg_start = 1'b1;
        state_nxt   = S_SEG_WAIT;
      end
      S_SEG_WAIT: begin
        if (i_seg_done) begin
          if (!i_sh.first && i_seg_ts <= prev_segment_ts_r) begin
            o_order_fail = 1'b1;
            state_nxt    = S_IDLE;
          end else if (col_check_r && pic_col_valid_r && col_r != pic_col_r) begin
            o_col_fail = 1'b1;
            state_nxt  = S_IDLE;
          end else begin
            if (col_check_r && !pic_col_valid_r) begin
              pic_col_valid_nxt = 1'b1;
              pic_col_nxt       = col_r;
            end
            // only the lists of an accepted segment damage the picture; a dependent one has its
            // independent segment's
            if (!i_sh.dependent && i_sh.slice_type != SLICE_I) begin
              info_nxt.uses_damaged_ref = info_r.uses_damaged_ref || i_dpb_uses_damaged;
              info_nxt.ref_jobs         = info_r.ref_jobs | i_dpb_ref_jobs;
            end
            prev_segment_ts_nxt = i_seg_ts;
            state_nxt           = S_SLICE_EMIT;
          end
        end
      end
      S_SLICE_EMIT: begin
        if (!i_out_busy) begin
          o_out_slice_start = 1'b1;
          state_nxt         = S_SLICE_EMIT_WAIT;
        end
      end
      S_SLICE_EMIT_WAIT: begin
        if (i_out_done) begin
          o_done    = 1'b1;
          state_nxt = S_IDLE;
        end
      end

      // end of the picture, with pic_info sent again to carry the damage of every segment's lists
      S_END_EMIT: begin
        if (!i_out_busy) begin
          info_valid_nxt  = 1'b1;
          o_out_end_start = 1'b1;
          state_nxt       = S_END_WAIT;
        end
      end
      S_END_WAIT: begin
        if (i_out_done) begin
          o_done    = 1'b1;
          state_nxt = S_IDLE;
        end
      end

      default: begin
        state_nxt = S_IDLE;
      end
    endcase
  end

  assign o_pic_info_valid = info_valid_r;
  assign o_pic_info       = info_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= S_IDLE;
      o_slot_busy      <= '0;
      info_valid_r     <= 1'b0;
      pic_slot_valid_r <= 1'b0;
      pic_damaged_r    <= 1'b0;
      o_conceal_valid  <= 1'b0;
      pic_col_valid_r  <= 1'b0;
    end else begin
      state_r          <= state_nxt;
      o_slot_busy      <= slot_busy_nxt;
      info_valid_r     <= info_valid_nxt;
      pic_slot_valid_r <= pic_slot_valid_nxt;
      pic_damaged_r    <= pic_damaged_nxt;
      o_conceal_valid  <= conceal_valid_nxt;
      pic_col_valid_r  <= pic_col_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    prev_segment_ts_r <= prev_segment_ts_nxt;
    o_slot_pic        <= slot_pic_nxt;
    o_pic_id          <= pic_id_nxt;
    o_pic_poc         <= pic_poc_nxt;
    pic_tid_r         <= pic_tid_nxt;
    col_r             <= col_nxt;
    col_check_r       <= col_check_nxt;
    pic_col_r         <= pic_col_nxt;
    o_pic_slot        <= pic_slot_nxt;
    info_r            <= info_nxt;
    o_conceal_slot    <= conceal_slot_nxt;
  end

`ifndef SYNTHESIS
  function automatic logic held_by_dpb(input pic_id_t id);
    for (int s = 0; s < DPB_SIZE; s++) begin
      if (i_dpb_entries[s].valid && !i_dpb_entries[s].generated && i_dpb_entries[s].pic_id == id) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic releases_held();
    for (int r = 0; r < DPB_SIZE; r++) begin
      if (i_ids_release_valid[r] && held_by_dpb(i_ids_release_id[r])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) (i_segment || i_conceal || i_end) |-> state_r == S_IDLE;
  endproperty
  assert property (p_start_when_idle);

  property p_one_start;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_segment, i_conceal, i_end});
  endproperty
  assert property (p_one_start);

  property p_record_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) (i_no_picture || i_store || i_drop_all) |-> state_r == S_IDLE;
  endproperty
  assert property (p_record_when_idle);

  property p_curr_count_agrees;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == S_LIST && i_sh.first) |-> i_dpb_num_curr == i_sh.num_curr;
  endproperty
  assert property (p_curr_count_agrees);

  // the header's count of a BLA or CRA picture is the one that the DPB walk finds
  property p_bla_cra_count_agrees;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == S_ALLOC && !i_conceal_mode && nal_is_bla_cra) |-> i_dpb_num_curr == i_sh.num_curr;
  endproperty
  assert property (p_bla_cra_count_agrees);

  property p_release_not_referenced;
    @(posedge i_clk) disable iff (!i_rst_n) state_r == S_INFO |-> !releases_held();
  endproperty
  assert property (p_release_not_referenced);

  property p_alloc_only_at_start;
    @(posedge i_clk) disable iff (!i_rst_n) o_ids_alloc |-> state_r == S_ALLOC;
  endproperty
  assert property (p_alloc_only_at_start);
`endif

endmodule
