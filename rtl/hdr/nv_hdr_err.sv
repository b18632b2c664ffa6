module nv_hdr_err
  import nv_pkg::*;
  import nv_hdr_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  job_t                 i_job,
  // where nv_hdr_ctl stands
  input  logic                 i_element_state,
  input  logic                 i_in_ps,
  input  logic                 i_in_slice,
  input  logic                 i_in_act,
  input  logic                 i_in_segment,
  input  logic                 i_slice_record,
  input  logic                 i_conceal_mode,
  // faults found by nv_hdr_ctl itself, acted on at once
  input  logic                 i_fail,
  input  err_class_e           i_fail_class,
  input  logic                 i_act_abort,
  input  logic                 i_tid_bad,
  input  logic                 i_layer_bad,
  input  logic                 i_vps_missing,
  input  logic [7:0]           i_act_fail_detail,
  input  logic                 i_seq_col_fail,
  input  logic                 i_seq_ref_missing,
  input  logic                 i_seq_bla_cra_refs,
  input  logic [7:0]           i_dpb_missing_poc,
  // faults of the field reader and the parsers, registered here
  input  logic                 i_rd_trunc,
  input  logic                 i_rd_overflow,
  input  logic                 i_ps_fail,
  input  err_class_e           i_ps_fail_class,
  input  logic [7:0]           i_ps_fail_detail,
  input  logic                 i_ps_at_stop,
  input  logic                 i_ps_fail_at_end,
  input  logic                 i_slice_fail,
  input  err_class_e           i_slice_fail_class,
  input  logic [7:0]           i_slice_fail_detail,
  input  fail_at_e             i_slice_fail_at,
  // element positions
  /* verilator lint_off UNUSEDSIGNAL */
  input  nv_pkg::ring_port_t   i_hring,
  input  slice_hdr_t           i_sh,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                 i_rd_start,
  input  logic                 i_rd_long,
  input  logic                 i_rd_done,
  input  logic                 i_slice_rps_flag,
  input  logic                 i_slice_poc_flag,
  input  logic                 i_slice_col_flag,
  input  logic                 i_slice_addr_flag,
  // a registered fault is acted on in this cycle
  output logic                 o_react,
  output logic                 o_trunc_or_overflow,
  output nv_pkg::err_event_t   o_err,
  output logic                 o_err_valid
);

  // detail of a segment that is not after the previous one in tile scan
  localparam logic [7:0] SEGMENT_ORDER = 8'd22;
  // detail of a collocated picture that differs, as the slice state of collocated_ref_idx
  localparam logic [7:0] COLLOCATED    = 8'd97;
  // detail of the NAL unit header, the state of nv_hdr_ctl that reads it
  localparam logic [7:0] NAL_HEADER    = 8'd4;
  // detail of a missing VPS, after those of nv_hdr_act's states
  localparam logic [7:0] VPS_MISSING   = 8'd168;
  // detail of a BLA or CRA picture with a current reference: the slice state of short_term_ref_pic_set_sps_flag
  localparam logic [7:0] BLA_CRA_REFS  = 8'd80;

  logic                    ev_trunc_r;
  logic                    ev_overflow_r;
  logic                    ev_ps_fail_r;
  err_class_e              ev_ps_class_r;
  logic [7:0]              ev_ps_detail_r;
  logic                    ev_ps_at_stop_r;
  logic                    ev_ps_at_end_r;
  logic                    ev_slice_fail_r;
  err_class_e              ev_slice_class_r;
  logic [7:0]              ev_slice_detail_r;
  fail_at_e                ev_slice_at_r;
  logic [BITPOS_W-1:0]     ev_pos_r;
  logic [BITPOS_W-1:0]     ev_after_pos_r;
  logic [15:0]             ev_slice_addr_r;
  logic [15:0]             ev_ctb_addr_r;
  logic [BITPOS_W-1:0]     elem_pos_r;
  logic [BITPOS_W-1:0]     prefix_pos_r;
  logic                    suffix;
  logic [BITPOS_W-1:0]     start_pos;
  logic [BITPOS_W-1:0]     after_pos_r;
  logic                    after_pending_r;
  logic [BITPOS_W-1:0]     rps_pos_r;
  logic [BITPOS_W-1:0]     poc_pos_r;
  logic [BITPOS_W-1:0]     col_pos_r;
  logic [BITPOS_W-1:0]     addr_pos_r;
  logic [BITPOS_W-1:0]     after_pos;
  logic [BITPOS_W-1:0]     slice_pos;
  logic                    slice_pos_fixed;
  err_event_t              err_nxt;
  err_event_t              err_r;
  logic                    err_valid_nxt;
  logic                    err_valid_r;

  assign o_react             = i_element_state &&
                               (ev_trunc_r || ev_overflow_r || ev_ps_fail_r || ev_slice_fail_r);
  assign o_trunc_or_overflow = i_element_state && (ev_trunc_r || ev_overflow_r);

  // a long Exp-Golomb code reads its suffix in the cycle after its prefix, where the window has moved past
  // the element's first bit, so the position of the prefix is kept for it
  assign suffix    = i_rd_start && i_rd_long;
  assign start_pos = suffix ? prefix_pos_r : i_hring.bit_pos;

  // the first bit after the last element, where a stop bit after an extension flag is missing
  assign after_pos = after_pending_r ? i_hring.bit_pos : after_pos_r;

  // faults of a later segment recorded at an earlier element than the one being read
  assign slice_pos_fixed = i_in_slice && ev_slice_fail_r && ev_slice_at_r != AT_ELEMENT;
  always_comb begin
    case (ev_slice_at_r)
      AT_NAL_TYPE:    slice_pos = BITPOS_W'(1);
      AT_TEMPORAL_ID: slice_pos = BITPOS_W'(13);
      AT_NO_OUTPUT:   slice_pos = BITPOS_W'(17);
      AT_POC_LSB:     slice_pos = poc_pos_r;
      default:        slice_pos = rps_pos_r;
    endcase
  end

  // event record
  always_comb begin
    err_valid_nxt = 1'b0;
    err_nxt       = err_r;

    if (i_seq_ref_missing) begin
      err_valid_nxt     = 1'b1;
      err_nxt.err_class = ERR_REF_MISSING;
      err_nxt.detail    = i_dpb_missing_poc;
    end

    if (i_seq_bla_cra_refs) begin
      err_valid_nxt     = 1'b1;
      err_nxt.err_class = ERR_SYNTAX_RANGE;
      err_nxt.detail    = BLA_CRA_REFS;
    end

    // recorded at slice_pic_parameter_set_id, the last element read
    if (i_vps_missing) begin
      err_valid_nxt     = 1'b1;
      err_nxt.err_class = ERR_PARAM_SET;
      err_nxt.detail    = VPS_MISSING;
    end

    // a failed concealment of a lost header repeats a fault already recorded
    if ((o_react || i_fail) && !i_act_abort && !i_conceal_mode) begin
      err_valid_nxt     = 1'b1;
      // a unit that ends where its stop bit should be lacks its trailing bits rather than an element
      err_nxt.err_class = ev_trunc_r ? (i_in_ps && ev_ps_at_stop_r ? ERR_RBSP_LEFTOVER : ERR_TRUNCATED) :
                          ev_ps_fail_r ? ev_ps_class_r :
                          ev_slice_fail_r ? ev_slice_class_r :
                          (i_fail ? i_fail_class : ERR_SYNTAX_RANGE);
      err_nxt.detail    = i_in_ps ? ev_ps_detail_r :
                          i_in_slice ? ev_slice_detail_r :
                          i_in_act ? i_act_fail_detail :
                          i_in_segment ? (i_seq_col_fail ? COLLOCATED : SEGMENT_ORDER) :
                          NAL_HEADER;
    end

    // the place of an event is loaded in every cycle and read only with a valid event, and a registered
    // fault takes the place and addresses of the cycle in which it was found
    err_nxt.job        = i_job;
    err_nxt.slice_addr = !i_slice_record ? '0 : o_react ? ev_slice_addr_r : i_sh.slice_addr;
    err_nxt.ctb_addr   = !i_slice_record ? '0 : o_react ? ev_ctb_addr_r : i_sh.addr;
    err_nxt.nal_offset = i_hring.nal_offset;
    err_nxt.bit_offset = i_seq_ref_missing || i_seq_bla_cra_refs ? rps_pos_r :
                         i_in_segment ? (i_seq_col_fail ? col_pos_r : addr_pos_r) :
                         slice_pos_fixed ? slice_pos :
                         i_in_ps && ev_ps_fail_r && ev_ps_at_end_r ? ev_after_pos_r :
                         i_layer_bad ? BITPOS_W'(7) :
                         i_tid_bad ? BITPOS_W'(13) :
                         o_react ? ev_pos_r : elem_pos_r;
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

  // nothing is taken while a fault is acted on, since the parsers are aborted in that cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_trunc_r      <= 1'b0;
      ev_overflow_r   <= 1'b0;
      ev_ps_fail_r    <= 1'b0;
      ev_slice_fail_r <= 1'b0;
      err_valid_r     <= 1'b0;
    end else begin
      ev_trunc_r      <= i_rd_trunc && !o_react;
      ev_overflow_r   <= i_rd_overflow && !o_react;
      ev_ps_fail_r    <= i_ps_fail && !o_react;
      ev_slice_fail_r <= i_slice_fail && !o_react;
      err_valid_r     <= err_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    err_r             <= err_nxt;
    ev_ps_class_r     <= i_ps_fail_class;
    ev_ps_detail_r    <= i_ps_fail_detail;
    ev_ps_at_stop_r   <= i_ps_at_stop;
    ev_ps_at_end_r    <= i_ps_fail_at_end;
    ev_slice_class_r  <= i_slice_fail_class;
    ev_slice_detail_r <= i_slice_fail_detail;
    ev_slice_at_r     <= i_slice_fail_at;
    ev_pos_r          <= i_rd_start ? start_pos : elem_pos_r;
    ev_after_pos_r    <= after_pos;
    ev_slice_addr_r   <= i_sh.slice_addr;
    ev_ctb_addr_r     <= i_sh.addr;
    if (i_rd_done) begin
      elem_pos_r <= start_pos;
    end
    if (!i_rd_long) begin
      prefix_pos_r <= i_hring.bit_pos;
    end
    after_pending_r <= i_rd_done;
    if (after_pending_r) begin
      after_pos_r <= i_hring.bit_pos;
    end
    if (i_slice_col_flag) begin
      col_pos_r <= i_hring.bit_pos;
    end
    if (i_slice_poc_flag) begin
      poc_pos_r <= i_hring.bit_pos;
    end
    if (i_slice_rps_flag) begin
      rps_pos_r <= i_hring.bit_pos;
    end
    if (i_slice_addr_flag) begin
      addr_pos_r <= i_hring.bit_pos;
    end
  end

`ifndef SYNTHESIS
  // a parser that fails stops by itself, so its fault comes alone
  property p_one_fault;
    @(posedge i_clk) disable iff (!i_rst_n) !(ev_ps_fail_r && ev_slice_fail_r);
  endproperty
  assert property (p_one_fault);

  // the sequencer's record of a picture's RPS comes alone
  property p_bla_cra_refs_alone;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_seq_bla_cra_refs |-> !(i_seq_ref_missing || i_vps_missing || o_react || i_fail);
  endproperty
  assert property (p_bla_cra_refs_alone);
`endif

endmodule
