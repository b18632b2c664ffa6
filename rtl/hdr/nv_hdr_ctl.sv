module nv_hdr_ctl
  import nv_pkg::*;
  import nv_hdr_pkg::*;
(
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic                        i_act_done,
  input  logic                        i_act_fail,
  input  err_class_e                  i_act_fail_class,
  input  logic [7:0]                  i_act_fail_detail,
  input  logic                        i_act_mem_abort,
  input  logic [5:0]                  i_act_pps,
  input  logic [31:0]                 i_act_sps_crc,
  input  logic [7:0]                  i_dpb_missing_poc,
  /* verilator lint_off UNUSEDSIGNAL */
  input  nv_pkg::ring_port_t          i_hring,
  /* verilator lint_on UNUSEDSIGNAL */
  input  nv_pkg::job_start_t          i_job,
  input  logic                        i_job_valid,
  input  nv_pkg::job_t                i_job_start,
  input  logic                        i_job_start_valid,
  input  nv_pkg::job_t                i_kill,
  input  logic                        i_kill_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input  nv_pkg::lookahead_t          i_la,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                        i_la_valid,
  input  logic                        i_ids_busy,
  input  logic                        i_mem_busy,
  input  logic                        i_mem_ram_en,
  input  logic                        i_mem_rd_start,
  input  logic                        i_mem_wr_start,
  input  logic                        i_out_ram_en,
  /* verilator lint_off UNUSEDSIGNAL */
  input  pps_rec_t                    i_pps,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                        i_ps_busy,
  input  logic                        i_ps_done,
  input  logic                        i_ps_fail,
  input  err_class_e                  i_ps_fail_class,
  input  logic [7:0]                  i_ps_fail_detail,
  input  logic                        i_ps_fail_at_end,
  input  logic                        i_ps_at_stop,
  input  logic [5:0]                  i_ps_id,
  input  logic                        i_ps_ok,
  input  logic [5:0]                  i_ps_max_layer_id,
  input  logic                        i_ps_ram_en,
  input  logic                        i_ps_rd_valid,
  input  logic [6:0]                  i_ps_rps_idx,
  input  logic [3:0]                  i_ps_rps_max_dec,
  input  logic [5:0]                  i_rd_advance,
  input  logic                        i_rd_done,
  input  logic                        i_rd_overflow,
  input  logic                        i_rd_trunc,
  input  logic                        i_rd_start,
  input  logic                        i_rd_long,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [31:0]                 i_rd_value,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                        i_rps_busy,
  input  logic                        i_rps_ram_en,
  input  logic                        i_rps_rd_valid,
  input  logic                        i_seq_done,
  input  stream_misc_t                i_seq_misc,
  input  logic                        i_seq_order_fail,
  input  logic                        i_seq_ref_missing,
  input  logic                        i_seq_bla_cra_refs,
  input  logic                        i_seq_started,
  /* verilator lint_off UNUSEDSIGNAL */
  input  slice_hdr_t                  i_sh,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                        i_slice_act_req,
  input  logic                        i_slice_done,
  input  logic                        i_slice_drop,
  input  logic                        i_slice_fail,
  input  err_class_e                  i_slice_fail_class,
  input  logic [7:0]                  i_slice_fail_detail,
  input  fail_at_e                    i_slice_fail_at,
  input  logic                        i_slice_ram_en,
  input  logic                        i_slice_rd_valid,
  input  logic                        i_slice_rps_flag,
  input  logic                        i_slice_poc_flag,
  input  logic                        i_slice_col_flag,
  input  logic                        i_seq_col_fail,
  input  logic                        i_slice_addr_flag,
  input  logic [6:0]                  i_slice_rps_idx,
  input  logic                        i_slice_skip,
  /* verilator lint_off UNUSEDSIGNAL */
  input  sps_rec_t                    i_sps,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                        i_state_busy,
  input  logic                        i_state_clear,
  input  logic                        i_state_done,
  input  stream_misc_t                i_state_misc,
  input  logic                        i_state_held_valid,
  input  sps_rec_t                    i_state_held,
  input  logic                        i_state_misc_valid,
  input  logic                        i_walk_mark_all,
  output logic [5:0]                  o_act_pps_id,
  output logic                        o_act_start,
  output logic                        o_conceal_mode,
  output logic                        o_dpb_mark_all,
  output job_start_t                  o_job,
  output sps_rec_t                    o_held,
  output stream_misc_t                o_misc,
  output logic                        o_nal_is_idr,
  output logic                        o_nal_is_irap,
  output logic [5:0]                  o_nal_type,
  output logic                        o_no_rasl,
  output nv_pkg::err_event_t          o_err,
  output logic                        o_err_valid,
  output nv_pkg::ring_ctl_t           o_hring_ctl,
  output logic                        o_job_ready,
  output logic                        o_la_ready,
  output logic                        o_pic_started,
  output logic                        o_ps_abort,
  output logic                        o_ps_start,
  output logic                        o_no_picture,
  output logic                        o_skipped,
  output logic                        o_seq_conceal,
  output logic                        o_seq_drop_all,
  output logic                        o_seq_end,
  output logic                        o_seq_segment,
  output logic                        o_seq_store,
  output logic [2:0]                  o_tid,
  output logic                        o_rd_flush,
  output logic [6:0]                  o_rps_idx,
  output logic                        o_rps_in_slice,
  output logic [3:0]                  o_rps_max_dec,
  output logic                        o_slice_abort,
  output logic                        o_slice_refused,
  output logic                        o_slice_act_done,
  output logic                        o_slice_start,
  output logic                        o_state_load_start,
  output logic                        o_state_store_start,
  output rd_kind_e                    o_top_rd_kind,
  output logic                        o_top_rd_valid,
  output logic [5:0]                  o_top_rd_width
);

  localparam logic [5:0] NAL_TSA_N    = 6'd2;
  localparam logic [5:0] NAL_STSA_R   = 6'd5;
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
    H_SEGMENT,
    H_PICTURE,
    H_HANDOVER,
    H_JOB_END,
    H_LA_END,
    H_JOB_ACK,
    H_JOB_STORE,
    H_JOB_STORE_WAIT,
    H_NAL_TYPE
  } hdr_state_e;

  logic                    abandon_nxt;
  logic                    abandon_r;
  logic                    act_abort;
  logic                    conceal_mode_nxt;
  logic                    drop_nxt;
  logic                    drop_r;
  logic                    fail;
  sps_rec_t                held_nxt;
  err_class_e              fail_class;
  job_start_t              job_nxt;
  logic [MAX_JOBS-1:0]     kill_pending_nxt;
  logic [MAX_JOBS-1:0]     kill_pending_r;
  logic                    killed_nxt;
  logic                    killed_r;
  stream_misc_t            misc_nxt;
  logic                    nal_is_slice;
  logic [5:0]              nal_type_nxt;
  logic                    pic_started_nxt;
  logic                    slice_record;
  logic                    err_valid;
  logic                    tid_bad;
  logic                    layer_bad;
  logic                    vps_missing;
  logic                    tid_rule_bad;
  logic [5:0]              hdr_type;
  logic                    skipped_nxt;
  logic                    skipped_r;
  hdr_state_e              state_nxt;
  hdr_state_e              state_r;
  logic [2:0]              tid_nxt;
  logic                    vcl_seen_nxt;
  logic                    vcl_seen_r;
  logic [15:0]             nal_hdr_r;

  // faults and requests of the field reader and the parsers, registered so that the state does not wait for
  // the reader's decode; each one is acted on in the next cycle
  logic                    element_state;
  logic                    react;
  logic                    reader_fault;
  logic                    ev_slice_skip_r;
  logic                    ev_slice_drop_r;
  logic                    ev_slice_act_req_r;

  // derived values

  assign nal_is_slice = o_nal_type <= 6'd9 || (o_nal_type >= NAL_BLA_W_LP && o_nal_type <= NAL_CRA);
  assign o_nal_is_irap  = o_nal_type >= NAL_BLA_W_LP && o_nal_type <= 6'd23;
  assign o_nal_is_idr   = o_nal_type == NAL_IDR_W || o_nal_type == NAL_IDR_N;
  assign o_no_rasl      = o_nal_is_idr || (o_nal_type >= NAL_BLA_W_LP && o_nal_type <= 6'd18) ||
                        (o_nal_type == NAL_CRA && o_misc.first_pic);

  // only a slice segment header record carries the segment's addresses
  assign slice_record = state_r == H_SLICE || state_r == H_ACT || state_r == H_SEGMENT;

  // TemporalId of IRAP, VPS, SPS, TSA and STSA units
  assign hdr_type     = nal_hdr_r[14:9];
  assign tid_rule_bad = nal_hdr_r[8:3] == 6'd0 &&
                        ((((hdr_type >= NAL_BLA_W_LP && hdr_type <= 6'd23) || hdr_type == NAL_VPS ||
                           hdr_type == NAL_SPS) && nal_hdr_r[2:0] != 3'd1) ||
                         (hdr_type >= NAL_TSA_N && hdr_type <= NAL_STSA_R && nal_hdr_r[2:0] == 3'd1));

  // nuh_layer_id against every VPS received, once there is one
  assign layer_bad = state_r == H_NAL_TYPE && !nal_hdr_r[15] && o_misc.vps_seen &&
                     nal_hdr_r[8:3] > o_misc.max_layer_id;

  // the NAL unit header is read as one element, so each fault is placed at its field by nv_hdr_err
  assign tid_bad = state_r == H_NAL_TYPE && !nal_hdr_r[15] && !layer_bad &&
                   (nal_hdr_r[2:0] == 3'd0 || tid_rule_bad);

  // an IRAP picture's SPS names a VPS never received: recorded, and the picture goes on
  assign vps_missing = state_r == H_ACT && i_act_done && !i_act_fail && !i_act_mem_abort && !o_conceal_mode &&
                       o_nal_is_irap && !o_misc.vps_valid[i_sps.vps_id];

  assign element_state = state_r == H_NAL_HDR || state_r == H_PS || state_r == H_SLICE;

  assign o_rps_in_slice = state_r != H_PS;
  assign o_rps_idx      = state_r == H_PS ? i_ps_rps_idx : i_slice_rps_idx;
  assign o_rps_max_dec  = state_r == H_PS ? i_ps_rps_max_dec : i_sps.max_dec_pic_buffering_minus1;

  always_comb begin
    state_nxt            = state_r;
    held_nxt             = o_held;
    job_nxt              = o_job;
    killed_nxt           = killed_r;
    kill_pending_nxt     = kill_pending_r;
    misc_nxt             = o_misc;
    pic_started_nxt      = o_pic_started;
    vcl_seen_nxt         = vcl_seen_r;
    skipped_nxt          = skipped_r;
    conceal_mode_nxt     = o_conceal_mode;
    abandon_nxt          = abandon_r;
    drop_nxt             = drop_r;
    act_abort            = 1'b0;
    nal_type_nxt         = o_nal_type;
    tid_nxt              = o_tid;

    o_job_ready          = 1'b0;
    o_la_ready           = 1'b0;
    o_hring_ctl          = '0;
    o_hring_ctl.advance  = i_rd_advance;
    o_top_rd_valid         = 1'b0;
    o_top_rd_kind          = RD_U;
    o_top_rd_width         = 6'd1;
    o_rd_flush             = 1'b0;
    o_ps_start             = 1'b0;
    o_slice_start          = 1'b0;
    o_slice_act_done       = 1'b0;
    o_act_start            = 1'b0;
    o_act_pps_id           = i_sh.pps_id;
    o_ps_abort             = 1'b0;
    o_state_load_start     = 1'b0;
    o_state_store_start    = 1'b0;
    o_seq_segment          = 1'b0;
    o_seq_conceal          = 1'b0;
    o_seq_end              = 1'b0;
    o_seq_store            = 1'b0;
    o_seq_drop_all         = 1'b0;
    o_no_picture           = 1'b0;
    o_dpb_mark_all         = i_walk_mark_all;
    fail                 = 1'b0;
    fail_class           = ERR_SYNTAX_RANGE;

    // kills
    // a kill that comes after nv_hdr has finished its job would otherwise stay pending for the next job of
    // the slot, so the pending kill is dropped when nv_bsdma takes that next job
    if (i_job_start_valid) begin
      kill_pending_nxt[i_job_start] = 1'b0;
    end
    if (i_kill_valid) begin
      if (state_r != H_IDLE && i_kill == o_job.job) begin
        killed_nxt = 1'b1;
      end else begin
        kill_pending_nxt[i_kill] = 1'b1;
      end
    end

    // a stream never seen, or a new sequence, starts empty
    if (i_state_clear) begin
      misc_nxt           = '0;
      misc_nxt.first_pic = 1'b1;
    end

    // picture and segment sequence
    if (i_seq_started) begin
      misc_nxt        = i_seq_misc;
      pic_started_nxt = 1'b1;
    end

    case (state_r)
      H_IDLE: begin
        o_job_ready = !i_state_busy;
        if (i_job_valid && !i_state_busy) begin
          job_nxt          = i_job;
          killed_nxt       = kill_pending_r[i_job.job] || (i_kill_valid && i_kill == i_job.job);
          kill_pending_nxt[i_job.job] = 1'b0;
          pic_started_nxt  = 1'b0;
          vcl_seen_nxt     = 1'b0;
          skipped_nxt      = 1'b0;
          conceal_mode_nxt = 1'b0;
          abandon_nxt      = 1'b0;
          o_state_load_start = 1'b1;
          state_nxt        = H_JOB_LOAD;
        end
      end

      H_JOB_LOAD: begin
        if (i_state_held_valid) begin
          held_nxt = i_state_held;
        end
        if (i_state_misc_valid) begin
          misc_nxt = i_state_misc;
        end
        if (i_state_done) begin
          // a new sequence drops the stream's pictures and queues their numbers
          if (o_job.rec.flags[JOB_FLAG_NEW_SEQUENCE]) begin
            misc_nxt           = '0;
            misc_nxt.first_pic = 1'b1;
            o_dpb_mark_all       = 1'b1;
            o_seq_drop_all       = 1'b1;
            state_nxt = H_JOB_RELEASE;
          end else begin
            state_nxt = H_NAL_WAIT;
          end
        end
      end
      H_JOB_RELEASE: begin
        if (!i_ids_busy) begin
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

      // nal_unit_header( ), decoded from a register in the next cycle
      H_NAL_HDR: begin
        o_top_rd_valid = !react;
        o_top_rd_width = 6'd16;
        if (i_rd_done) begin
          nal_type_nxt = i_rd_value[14:9];
          tid_nxt      = i_rd_value[2:0] - 3'd1;
          state_nxt    = H_NAL_TYPE;
        end
      end
      H_NAL_TYPE: begin
        if (nal_hdr_r[15] || layer_bad || nal_hdr_r[2:0] == 3'd0 || tid_rule_bad) begin
          fail     = 1'b1;
          drop_nxt = 1'b1;
        end else if (nal_hdr_r[8:3] != 6'd0) begin
          drop_nxt  = 1'b1;
          state_nxt = nal_hdr_r[14:9] <= 6'd31 ? H_LA_POP : H_NAL_DONE;
        end else begin
          case (nal_hdr_r[14:9])
            NAL_VPS, NAL_SPS, NAL_PPS: begin
              o_ps_start  = 1'b1;
              state_nxt = H_PS;
            end
            NAL_EOS: begin
              misc_nxt.first_pic = 1'b1;
              state_nxt          = H_NAL_DONE;
            end
            default: begin
              state_nxt = nal_hdr_r[14:9] <= 6'd31 ? H_LA_POP : H_NAL_DONE;
            end
          endcase
        end
      end

      H_PS: begin
        if (i_ps_done) begin
          case (o_nal_type)
            NAL_VPS: begin
              // a VPS once received stays so, even when a later copy of it fails
              if (i_ps_ok) begin
                misc_nxt.vps_valid[i_ps_id[3:0]] = 1'b1;
              end
              if (i_ps_ok && (!o_misc.vps_seen || i_ps_max_layer_id > o_misc.max_layer_id)) begin
                misc_nxt.vps_seen     = 1'b1;
                misc_nxt.max_layer_id = i_ps_max_layer_id;
              end
            end
            NAL_SPS: misc_nxt.sps_valid[i_ps_id[3:0]] = i_ps_ok;
            default: misc_nxt.pps_valid[i_ps_id]      = i_ps_ok;
          endcase
          state_nxt = H_NAL_DONE;
        end
      end

      H_NAL_DONE: begin
        o_hring_ctl.done = 1'b1;
        o_rd_flush         = 1'b1;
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
            o_slice_start  = 1'b1;
            state_nxt    = H_SLICE;
          end
        end
      end

      // activation in its own unit, between the parts of the slice segment header
      H_ACT: begin
        if (i_act_fail) begin
          fail       = 1'b1;
          fail_class = i_act_fail_class;
        end else if (i_act_mem_abort) begin
          abandon_nxt = 1'b1;
          act_abort   = 1'b1;
        end else if (i_act_done) begin
          if (o_conceal_mode) begin
            o_seq_conceal = 1'b1;
            state_nxt     = H_PICTURE;
          end else begin
            misc_nxt.active_valid = 1'b1;
            misc_nxt.active_sps   = i_pps.sps_id;
            misc_nxt.active_pps   = i_act_pps;
            misc_nxt.active_crc   = i_act_sps_crc;
            held_nxt              = i_sps;
            o_slice_act_done        = 1'b1;
            state_nxt             = H_SLICE;
          end
        end
      end

      // slice_segment_header( ) in its own parser, activation between its parts
      H_SLICE: begin
        if (ev_slice_skip_r) begin
          skipped_nxt = 1'b1;
          state_nxt   = H_NAL_DONE;
        end else if (ev_slice_drop_r) begin
          state_nxt = H_NAL_DONE;
        end else if (ev_slice_act_req_r) begin
          o_act_start = 1'b1;
          state_nxt = H_ACT;
        end else if (i_slice_done) begin
          o_seq_segment = 1'b1;
          state_nxt     = H_SEGMENT;
        end
      end

      // picture setup, lists, segment addresses and the slice stream in nv_hdr_seq
      H_SEGMENT: begin
        if (i_seq_order_fail || i_seq_col_fail) begin
          fail       = 1'b1;
          fail_class = ERR_SLICE_ORDER;
        end else if (i_seq_done) begin
          state_nxt = H_HANDOVER;
        end
      end
      H_PICTURE: begin
        if (i_seq_done) begin
          state_nxt = H_LA_END;
        end
      end
      H_HANDOVER: begin
        o_hring_ctl.handover = 1'b1;
        o_rd_flush             = 1'b1;
        state_nxt            = H_NAL_GAP;
      end

      // end of the job's data
      H_JOB_END: begin
        if (!o_pic_started && vcl_seen_r && !skipped_r && !killed_r && !abandon_r && o_misc.active_valid &&
            o_misc.pps_valid[o_misc.active_pps] && o_misc.sps_valid[o_misc.active_sps]) begin
          conceal_mode_nxt = 1'b1;
          o_act_start        = 1'b1;
          o_act_pps_id       = o_misc.active_pps;
          state_nxt        = H_ACT;
        end else if (o_pic_started) begin
          o_seq_end = 1'b1;
          state_nxt = H_PICTURE;
        end else begin
          o_no_picture = 1'b1;
          state_nxt    = H_LA_END;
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
        o_rd_flush         = 1'b1;
        o_seq_store      = o_pic_started;
        state_nxt        = H_JOB_STORE;
      end
      H_JOB_STORE: begin
        o_state_store_start = 1'b1;
        state_nxt         = H_JOB_STORE_WAIT;
      end
      H_JOB_STORE_WAIT: begin
        if (i_state_done) begin
          state_nxt = H_IDLE;
        end
      end

      default: begin
        state_nxt = H_IDLE;
      end
    endcase

    // a reader fault or a failed element ends the NAL unit
    // the slice parser ends its own faults, so they are not fed back to it through the abort
    o_slice_abort   = reader_fault || act_abort || fail;
    o_slice_refused = (react || fail || act_abort) && slice_record;
    if (react || fail || act_abort) begin
      o_ps_abort = 1'b1;
      if (o_conceal_mode) begin
        conceal_mode_nxt = 1'b0;
        state_nxt        = H_LA_END;
      end else if (state_r == H_NAL_HDR || (state_r == H_NAL_TYPE && nal_hdr_r[14:9] <= 6'd31)) begin
        // a unit that ends inside its header is taken as a VCL unit
        state_nxt = H_LA_POP;
      end else begin
        state_nxt = H_NAL_DONE;
      end
    end
    // only the activation runs in concealment, so its outcome alone ends the picture, off the reader's path
    if (o_conceal_mode && state_r == H_ACT && (i_act_fail || i_act_mem_abort)) begin
      o_no_picture = 1'b1;
    end
  end

  assign o_skipped   = skipped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r            <= H_IDLE;
      killed_r           <= 1'b0;
      kill_pending_r     <= '0;
      o_misc             <= '0;
      o_pic_started      <= 1'b0;
      vcl_seen_r         <= 1'b0;
      skipped_r          <= 1'b0;
      o_conceal_mode     <= 1'b0;
      abandon_r          <= 1'b0;
      drop_r             <= 1'b0;
      ev_slice_skip_r    <= 1'b0;
      ev_slice_drop_r    <= 1'b0;
      ev_slice_act_req_r <= 1'b0;
    end else begin
      // nothing is taken while a fault is acted on, since the parsers are aborted in that cycle
      ev_slice_skip_r    <= i_slice_skip && !react;
      ev_slice_drop_r    <= i_slice_drop && !react;
      ev_slice_act_req_r <= i_slice_act_req && !react;
      state_r            <= state_nxt;
      killed_r           <= killed_nxt;
      kill_pending_r     <= kill_pending_nxt;
      o_misc             <= misc_nxt;
      o_pic_started      <= pic_started_nxt;
      vcl_seen_r         <= vcl_seen_nxt;
      skipped_r          <= skipped_nxt;
      o_conceal_mode     <= conceal_mode_nxt;
      abandon_r          <= abandon_nxt;
      drop_r             <= drop_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    o_job             <= job_nxt;
    o_nal_type        <= nal_type_nxt;
    o_tid             <= tid_nxt;
    o_held            <= held_nxt;
    if (state_r == H_NAL_HDR && i_rd_done) begin
      nal_hdr_r <= i_rd_value[15:0];
    end
  end

  // error events
  nv_hdr_err u_err (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_job(o_job.job),
    .i_element_state(element_state),
    .i_in_ps(state_r == H_PS),
    .i_in_slice(state_r == H_SLICE),
    .i_in_act(state_r == H_ACT),
    .i_in_segment(state_r == H_SEGMENT),
    .i_slice_record(slice_record),
    .i_conceal_mode(o_conceal_mode),
    .i_fail(fail),
    .i_fail_class(fail_class),
    .i_act_abort(act_abort),
    .i_tid_bad(tid_bad),
    .i_layer_bad(layer_bad),
    .i_vps_missing(vps_missing),
    .i_act_fail_detail(i_act_fail_detail),
    .i_seq_col_fail(i_seq_col_fail),
    .i_seq_ref_missing(i_seq_ref_missing),
    .i_seq_bla_cra_refs(i_seq_bla_cra_refs),
    .i_dpb_missing_poc(i_dpb_missing_poc),
    .i_rd_trunc(i_rd_trunc),
    .i_rd_overflow(i_rd_overflow),
    .i_ps_fail(i_ps_fail),
    .i_ps_fail_class(i_ps_fail_class),
    .i_ps_fail_detail(i_ps_fail_detail),
    .i_ps_at_stop(i_ps_at_stop),
    .i_ps_fail_at_end(i_ps_fail_at_end),
    .i_slice_fail(i_slice_fail),
    .i_slice_fail_class(i_slice_fail_class),
    .i_slice_fail_detail(i_slice_fail_detail),
    .i_slice_fail_at(i_slice_fail_at),
    .i_hring(i_hring),
    .i_sh(i_sh),
    .i_rd_start(i_rd_start),
    .i_rd_long(i_rd_long),
    .i_rd_done(i_rd_done),
    .i_slice_rps_flag(i_slice_rps_flag),
    .i_slice_poc_flag(i_slice_poc_flag),
    .i_slice_col_flag(i_slice_col_flag),
    .i_slice_addr_flag(i_slice_addr_flag),
    .o_react(react),
    .o_trunc_or_overflow(reader_fault),
    .o_err(o_err),
    .o_err_valid(err_valid)
  );

  // the data of a killed job ends wherever its fetch stood, so a header cut there is not recorded
  assign o_err_valid = err_valid && !killed_r;

`ifndef SYNTHESIS
  property p_one_reader;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_top_rd_valid, i_ps_rd_valid, i_rps_rd_valid, i_slice_rd_valid});
  endproperty
  assert property (p_one_reader);

  property p_one_ram_user;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_mem_ram_en, i_ps_ram_en, i_rps_ram_en, i_out_ram_en, i_slice_ram_en});
  endproperty
  assert property (p_one_ram_user);


  property p_handover_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) o_hring_ctl.handover |-> i_hring.bit_pos[2:0] == 3'd0;
  endproperty
  assert property (p_handover_aligned);

  property p_advance_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) o_hring_ctl.advance <= i_hring.avail;
  endproperty
  assert property (p_advance_bounded);

  property p_mem_idle_at_start;
    @(posedge i_clk) disable iff (!i_rst_n) (i_mem_wr_start || i_mem_rd_start) |-> !i_mem_busy;
  endproperty
  assert property (p_mem_idle_at_start);

  property p_la_matches_ring;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == H_LA_POP && i_la_valid && !i_la.job_end && !drop_r) |->
      (i_la.nal_offset == i_hring.nal_offset && i_la.job == i_hring.job);
  endproperty
  assert property (p_la_matches_ring);

  property p_ps_parser_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_ps_busy |-> state_r == H_PS;
  endproperty
  assert property (p_ps_parser_idle);

  property p_rps_parser_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_rps_busy |-> (state_r == H_PS || state_r == H_SLICE);
  endproperty
  assert property (p_rps_parser_idle);

  property p_slice_pps_active;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == H_SLICE && i_slice_done) |-> i_sh.pps_id == o_misc.active_pps;
  endproperty
  assert property (p_slice_pps_active);

  // the ring reports the header fields
  property p_ring_header_agrees;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == H_NAL_HDR && i_rd_done) |-> (i_rd_value[2:0] == i_hring.temporal_id_plus1 &&
                                             i_rd_value[14:9] == i_hring.nal_type);
  endproperty
  assert property (p_ring_header_agrees);

  // a parser that fails stops by itself, so no other request of it is registered beside its fault
  property p_fault_alone;
    @(posedge i_clk) disable iff (!i_rst_n)
      react |-> !(ev_slice_skip_r || ev_slice_drop_r || ev_slice_act_req_r);
  endproperty
  assert property (p_fault_alone);


  property p_seq_reports_in_wait;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_seq_done || i_seq_order_fail || i_seq_ref_missing || i_seq_started) |->
      (state_r == H_SEGMENT || state_r == H_PICTURE);
  endproperty
  assert property (p_seq_reports_in_wait);

  // no field is read while the sequence runs, so no reader fault can end it
  property p_no_read_in_seq;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == H_SEGMENT || state_r == H_PICTURE) |-> !(i_rd_trunc || i_rd_overflow);
  endproperty
  assert property (p_no_read_in_seq);

`endif

endmodule
