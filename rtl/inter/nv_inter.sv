module nv_inter #(
  parameter int unsigned NUM_STREAMS = 16,
  parameter int unsigned MAX_PIC_WIDTH = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176,
  parameter int unsigned MAX_BIT_DEPTH = 10
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_mv_valid,
  output logic o_mv_ready,
  input  nv_pkg::mv_rec_t i_mv,
  output logic o_ref_rd_req_valid,
  input  logic i_ref_rd_req_ready,
  output nv_axi_pkg::mem_rd_req_t o_ref_rd_req,
  input  logic i_ref_rd_data_valid,
  input  nv_axi_pkg::mem_rd_data_t i_ref_rd_data,
  input  nv_pkg::watermark_t i_wm,
  output logic o_ipred_valid,
  input  logic i_ipred_ready,
  output nv_pkg::ipred_rec_t o_ipred,
  output logic o_err_valid,
  output nv_pkg::err_event_t o_err
);

  import nv_pkg::*;
  import nv_inter_pkg::*;

  localparam int unsigned IN_DEPTH   = 4;
  localparam int unsigned PIC_BITS   = PIC_PARAM_BEATS * PARAM_W;
  localparam int unsigned SLICE_BITS = SLICE_PARAM_BEATS * PARAM_W;

  typedef enum logic [1:0] {
    I_IDLE,
    I_WEIGHTS,
    I_PU_HEAD,
    I_PASSES
  } inter_state_e;

  inter_state_e state_r;
  inter_state_e state_nxt;
  logic         fetch_busy;
  logic         cache_flush;

  // input FIFO
  logic    head_valid;
  logic    head_pop;
  mv_rec_t head;
  logic [$clog2(IN_DEPTH+1)-1:0] in_count;

  nv_fifo #(
    .WIDTH($bits(mv_rec_t)),
    .DEPTH(IN_DEPTH)
  ) u_in (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(i_mv_valid),
    .o_push_ready(o_mv_ready),
    .i_push_data(i_mv),
    .o_pop_valid(head_valid),
    .i_pop_ready(head_pop),
    .o_pop_data(head),
    .o_count(in_count)
  );

  param_beat_t head_beat;
  ctu_info_t   head_info;
  mv_pu_t      head_pu;

  assign head_beat = param_beat_t'(head.payload[BEAT_W-1:0]);
  assign head_info = ctu_info_t'(head.payload[CTU_INFO_W-1:0]);
  assign head_pu   = mv_pu_t'(head.payload[$bits(mv_pu_t)-1:0]);

  // output register slice
  logic       out_push;
  logic       out_ready;
  ipred_rec_t out_data;

  nv_skid #(.WIDTH($bits(ipred_rec_t))) u_out (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(out_push),
    .o_ready(out_ready),
    .i_data(out_data),
    .o_valid(o_ipred_valid),
    .i_ready(i_ipred_ready),
    .o_data(o_ipred)
  );

  // the whole parameter records are kept; this unit reads some of their fields
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PIC_BITS-1:0]   pic_bits_r;
  logic [SLICE_BITS-1:0] slice_bits_r;
  pic_param_t            pic;
  slice_param_t          slice;
  ctu_info_t             ctu_r;
  ref_pic_t              pass_ref;
  mv_pu_t                pu_r;
  logic                  explicit_r;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pic   = pic_param_t'(pic_bits_r[$bits(pic_param_t)-1:0]);
  assign slice = slice_param_t'(slice_bits_r[$bits(slice_param_t)-1:0]);

  // explicit weights, index 16 * list + ref_idx
  logic    weight_wr;
  logic [4:0] weight_rd_addr;
  weight_t weight_q;
  weight_t weight_l0_r;

  assign weight_wr = state_r == I_IDLE && head_valid && head.kind == K_AUX && head_beat.aux == AUX_WEIGHT;

  nv_ram_1r1w #(
    .WIDTH($bits(weight_t)),
    .DEPTH(32)
  ) u_weights (
    .i_clk(i_clk),
    .i_rd_en(!weight_wr),
    .i_rd_addr(weight_rd_addr),
    .o_rd_data(weight_q),
    .i_wr_en(weight_wr),
    .i_wr_addr(head_beat.index[4:0]),
    .i_wr_data(weight_t'(head_beat.word[$bits(weight_t)-1:0]))
  );

  // passes of the PU: luma then chroma, list 0 then list 1
  logic   chroma_r;
  logic   list_r;
  logic   bi;
  logic   last_pass;

  assign bi        = pu_r.pred_l0 && pu_r.pred_l1;
  assign last_pass = chroma_r && (list_r || !bi);

  pass_t          pass_nxt;
  ref_entry_t     pass_entry;
  mv_t            pass_mv;
  logic [X_W-1:0] pu_abs_x;
  logic [Y_W-1:0] pu_abs_y;

  assign pass_entry = list_r ? pu_r.ref_l1 : pu_r.ref_l0;
  assign pass_mv    = list_r ? pu_r.mv_l1 : pu_r.mv_l0;
  assign pass_ref   = pic.refs[pass_entry.slot];
  assign pu_abs_x   = (X_W'(ctu_r.ctb_x) << pic.log2_ctb) + X_W'(pu_r.x);
  assign pu_abs_y   = (Y_W'(ctu_r.ctb_y) << pic.log2_ctb) + Y_W'(pu_r.y);

  always_comb begin
    logic signed [POS_W-1:0] last_x;
    logic [X_W-1:0]        first_cx;
    logic [X_W-1:0]        last_cx;
    logic [X_W+2:0]        first_byte;
    logic [X_W+2:0]        last_byte;
    logic [2:0]            elem_bytes;
    pass_nxt           = '0;
    pass_nxt.chroma    = chroma_r;
    pass_nxt.grey      = pass_entry.grey;
    pass_nxt.bytes     = pic.p010 ? 2'd2 : 2'd1;
    pass_nxt.strips    = 4'((pu_r.w + 7'd7) >> 3);
    if (chroma_r) begin
      pass_nxt.x0        = $signed(POS_W'(pu_abs_x >> 1)) + POS_W'(pass_mv.x >>> 3) - 1'b1;
      pass_nxt.y0        = $signed(POS_W'(pu_abs_y >> 1)) + POS_W'(pass_mv.y >>> 3) - 1'b1;
      pass_nxt.rows      = ROW_W'((pu_r.h >> 1) + 7'd3);
      pass_nxt.frac_x    = pass_mv.x[2:0];
      pass_nxt.frac_y    = pass_mv.y[2:0];
      pass_nxt.bit_depth = pic.bit_depth_chroma;
      pass_nxt.plane_w   = pic.width >> 1;
      pass_nxt.plane_h   = pic.height >> 1;
      last_x             = pass_nxt.x0 + POS_W'({pass_nxt.strips, 2'b00}) + POS_W'(2);
      elem_bytes         = {pass_nxt.bytes, 1'b0};
    end else begin
      pass_nxt.x0        = $signed(POS_W'(pu_abs_x)) + POS_W'(pass_mv.x >>> 2) - POS_W'(3);
      pass_nxt.y0        = $signed(POS_W'(pu_abs_y)) + POS_W'(pass_mv.y >>> 2) - POS_W'(3);
      pass_nxt.rows      = ROW_W'(pu_r.h + 7'd7);
      pass_nxt.frac_x    = {1'b0, pass_mv.x[1:0]};
      pass_nxt.frac_y    = {1'b0, pass_mv.y[1:0]};
      pass_nxt.bit_depth = pic.bit_depth_luma;
      pass_nxt.plane_w   = pic.width;
      pass_nxt.plane_h   = pic.height;
      last_x             = pass_nxt.x0 + POS_W'({pass_nxt.strips, 3'b000}) + POS_W'(6);
      elem_bytes         = {1'b0, pass_nxt.bytes};
    end
    first_cx  = pass_nxt.x0 < 0 ? '0 : pass_nxt.x0 >= $signed(POS_W'(pass_nxt.plane_w)) ? pass_nxt.plane_w - 1'b1
                                                                                   : X_W'(pass_nxt.x0);
    last_cx   = last_x < 0 ? '0 : last_x >= $signed(POS_W'(pass_nxt.plane_w)) ? pass_nxt.plane_w - 1'b1 : X_W'(last_x);
    first_byte = (X_W + 3)'(first_cx) * (X_W + 3)'(elem_bytes);
    last_byte  = (X_W + 3)'(last_cx + 1'b1) * (X_W + 3)'(elem_bytes) - 1'b1;
    pass_nxt.beat0     = 7'(first_byte >> 5);
    pass_nxt.row_beats = 3'((last_byte >> 5) - (first_byte >> 5) + 1'b1);
  end

  fetch_job_t  fetch_job;
  filter_job_t filter_job;

  always_comb begin
    fetch_job.pass      = pass_nxt;
    fetch_job.slot      = pass_entry.slot;
    fetch_job.base      = chroma_r ? pass_ref.ref_chroma_base : pass_ref.ref_luma_base;
    fetch_job.pitch     = pass_ref.pitch;
    fetch_job.in_flight = pass_ref.in_flight;
    fetch_job.ref_job   = pass_ref.job;
    filter_job.pass           = pass_nxt;
    filter_job.combine        = !bi ? COMBINE_UNI : list_r ? COMBINE_SECOND : COMBINE_FIRST;
    filter_job.weighted       = explicit_r;
    filter_job.denom          = chroma_r ? slice.chroma_log2_weight_denom : slice.luma_log2_weight_denom;
    filter_job.weight_l0      = weight_l0_r;
    filter_job.weight_l1      = weight_q;
    filter_job.uni_l1         = !pu_r.pred_l0;
    filter_job.first_of_plane = list_r == !pu_r.pred_l0;
    filter_job.last_of_plane  = list_r || !bi;
  end

  // queues between the sequencer, the fetch, the filter and the read-out
  logic        fetch_q_push;
  logic        fetch_q_ready;
  logic        fetch_q_valid;
  logic        fetch_q_pop;
  fetch_job_t  fetch_head;
  logic        filter_q_push;
  logic        filter_q_ready;
  logic        filter_q_valid;
  logic        filter_q_pop;
  filter_job_t filter_head;
  logic        out_q_push;
  logic        out_q_ready;
  logic        out_q_valid;
  logic        out_q_pop;
  out_job_t    out_q_data;
  out_job_t    out_head;

  nv_fifo #(
    .WIDTH($bits(fetch_job_t)),
    .DEPTH(2)
  ) u_fetch_q (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(fetch_q_push),
    .o_push_ready(fetch_q_ready),
    .i_push_data(fetch_job),
    .o_pop_valid(fetch_q_valid),
    .i_pop_ready(fetch_q_pop),
    .o_pop_data(fetch_head),
    .o_count()
  );

  nv_fifo #(
    .WIDTH($bits(filter_job_t)),
    .DEPTH(8)
  ) u_filter_q (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(filter_q_push),
    .o_push_ready(filter_q_ready),
    .i_push_data(filter_job),
    .o_pop_valid(filter_q_valid),
    .i_pop_ready(filter_q_pop),
    .o_pop_data(filter_head),
    .o_count()
  );

  nv_fifo #(
    .WIDTH($bits(out_job_t)),
    .DEPTH(4)
  ) u_out_q (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(out_q_push),
    .o_push_ready(out_q_ready),
    .i_push_data(out_q_data),
    .o_pop_valid(out_q_valid),
    .i_pop_ready(out_q_pop),
    .o_pop_data(out_head),
    .o_count()
  );

  // sequencer
  ipred_pu_t pu_head;

  always_comb begin
    pu_head            = '0;
    pu_head.x          = pu_r.x;
    pu_head.y          = pu_r.y;
    pu_head.w          = pu_r.w;
    pu_head.h          = pu_r.h;
    pu_head.last_in_cu = pu_r.last_in_cu;
  end

  always_comb begin
    state_nxt      = state_r;
    head_pop       = 1'b0;
    cache_flush    = 1'b0;
    out_q_push     = 1'b0;
    out_q_data     = '0;
    fetch_q_push   = 1'b0;
    filter_q_push  = 1'b0;
    weight_rd_addr = {1'b0, head_pu.ref_idx_l0};

    case (state_r)
      I_IDLE: begin
        if (head_valid) begin
          case (head.kind)
            K_PIC: begin
              // line tags name DPB slots, which a new picture may fill with other pictures
              if (head_beat.index != '0 || (!fetch_q_valid && !fetch_busy)) begin
                head_pop    = 1'b1;
                cache_flush = head_beat.index == '0;
              end
            end
            K_SLICE, K_AUX: begin
              head_pop = 1'b1;
            end
            K_DATA: begin
              head_pop  = 1'b1;
              state_nxt = I_WEIGHTS;
            end
            default: begin
              if (out_q_ready) begin
                head_pop       = 1'b1;
                out_q_push     = 1'b1;
                out_q_data.rec = '{kind: head.kind, beat_kind: IPRED_PU,
                                   payload: head.kind == K_CTU ? SAMPLE_PAYLOAD_W'(head_info) : '0};
              end
            end
          endcase
        end
      end

      I_WEIGHTS: begin
        weight_rd_addr = {1'b1, pu_r.ref_idx_l1};
        state_nxt      = I_PU_HEAD;
      end

      I_PU_HEAD: begin
        weight_rd_addr = {1'b1, pu_r.ref_idx_l1};
        if (out_q_ready) begin
          out_q_push       = 1'b1;
          out_q_data.is_pu = 1'b1;
          out_q_data.rec   = '{kind: K_DATA, beat_kind: IPRED_PU, payload: SAMPLE_PAYLOAD_W'(pu_head)};
          state_nxt        = I_PASSES;
        end
      end

      I_PASSES: begin
        weight_rd_addr = {1'b1, pu_r.ref_idx_l1};
        if (fetch_q_ready && filter_q_ready) begin
          fetch_q_push  = 1'b1;
          filter_q_push = 1'b1;
          if (last_pass) begin
            state_nxt = I_IDLE;
          end
        end
      end

      default: state_nxt = I_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= I_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == I_IDLE && head_valid) begin
      if (head.kind == K_PIC && 32'(head_beat.index) < PIC_PARAM_BEATS) begin
        pic_bits_r[PARAM_W * head_beat.index +: PARAM_W] <= head_beat.word;
      end
      if (head.kind == K_SLICE && 32'(head_beat.index) < SLICE_PARAM_BEATS) begin
        slice_bits_r[PARAM_W * head_beat.index +: PARAM_W] <= head_beat.word;
      end
      if (head.kind == K_CTU) begin
        ctu_r <= head_info;
      end
      if (head.kind == K_DATA) begin
        pu_r     <= head_pu;
        chroma_r <= 1'b0;
        list_r   <= !head_pu.pred_l0;
      end
    end
    if (state_r == I_WEIGHTS) begin
      weight_l0_r <= weight_q;
      explicit_r  <= slice.weights_present &&
                     ((slice.slice_type == SLICE_P && pic.weighted_pred) ||
                      (slice.slice_type == SLICE_B && pic.weighted_bipred));
    end
    if (state_r == I_PASSES && fetch_q_ready && filter_q_ready) begin
      if (bi && !list_r) begin
        list_r <= 1'b1;
      end else begin
        chroma_r <= 1'b1;
        list_r   <= !pu_r.pred_l0;
      end
    end
  end

  // fetch and filter share the window ring
  logic                  fetch_start;
  logic                  cache_hit;
  logic                  cache_miss;
  logic [RING_W-1:0]     fetch_base_r;
  logic [RING_W:0]       ring_free_r;
  logic [3:0]            passes_ahead_r;
  logic [RING_SPAN-1:0]  row_ready;
  logic                  win_rd_en;
  logic [WIN_ADDR_W-1:0] win_addr_even;
  logic [WIN_ADDR_W-1:0] win_addr_odd;
  logic [255:0]          win_even;
  logic [255:0]          win_odd;
  logic                  fetch_bus_error;
  logic                  filter_start;
  logic                  filter_idle;
  logic [RING_W-1:0]     filter_base_r;
  logic                  filter_valid;
  logic [5:0]            filter_row;
  logic [2:0]            filter_strip;
  inter_row_t            filter_values;
  logic                  filter_done;
  filter_job_t           job_r;
  logic                  job_active_r;
  logic [1:0]            plane_ready;

  // a pass takes its rows of the ring when its fetch starts and gives them back when its filtering ends
  assign fetch_start = fetch_q_valid && !fetch_busy && ring_free_r >= (RING_W + 1)'(fetch_head.pass.rows);
  assign fetch_q_pop = fetch_start;

  nv_inter_fetch u_fetch (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_flush(cache_flush),
    .i_start(fetch_start && !fetch_head.pass.grey),
    .i_base_row(fetch_base_r),
    .i_pass(fetch_head.pass),
    .i_slot(fetch_head.slot),
    .i_base(fetch_head.base),
    .i_pitch(fetch_head.pitch),
    .i_in_flight(fetch_head.in_flight),
    .i_ref_job(fetch_head.ref_job),
    .i_job(pic.job),
    .i_wm(i_wm),
    .o_busy(fetch_busy),
    .o_row_ready(row_ready),
    .o_req_valid(o_ref_rd_req_valid),
    .i_req_ready(i_ref_rd_req_ready),
    .o_req(o_ref_rd_req),
    .i_data_valid(i_ref_rd_data_valid),
    .i_data(i_ref_rd_data),
    .i_rd_en(win_rd_en),
    .i_rd_addr_even(win_addr_even),
    .i_rd_addr_odd(win_addr_odd),
    .o_rd_even(win_even),
    .o_rd_odd(win_odd),
    .o_bus_error(fetch_bus_error),
    .o_hit(cache_hit),
    .o_miss(cache_miss)
  );

  // the filter takes the next pass once its fetch has started and the last one has left the weighting, and a
  // plane's first pass only once the read-out has emptied that plane's buffer
  logic c1_valid_r;
  logic c2_valid_r;
  logic c2_done_r;

  assign filter_start = filter_q_valid && !job_active_r && filter_idle && !c1_valid_r && !c2_valid_r
                        && passes_ahead_r != '0
                        && !(filter_head.first_of_plane && plane_ready[filter_head.pass.chroma]);
  assign filter_q_pop = filter_start;

  nv_inter_filter u_filter (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(filter_start),
    .i_base_row(filter_base_r),
    .i_pass(filter_head.pass),
    .i_row_ready(row_ready),
    .o_rd_en(win_rd_en),
    .o_rd_addr_even(win_addr_even),
    .o_rd_addr_odd(win_addr_odd),
    .i_rd_even(win_even),
    .i_rd_odd(win_odd),
    .o_valid(filter_valid),
    .o_row(filter_row),
    .o_strip(filter_strip),
    .o_values(filter_values),
    .o_done(filter_done),
    .o_idle(filter_idle)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_base_r   <= '0;
      filter_base_r  <= '0;
      ring_free_r    <= (RING_W + 1)'(RING_ROWS);
      passes_ahead_r <= '0;
      job_active_r   <= 1'b0;
    end else begin
      if (fetch_start) begin
        fetch_base_r <= ring_add(fetch_base_r, fetch_head.pass.rows);
      end
      if (filter_start) begin
        job_active_r  <= 1'b1;
        filter_base_r <= ring_add(filter_base_r, filter_head.pass.rows);
      end else if (c2_done_r) begin
        job_active_r <= 1'b0;
      end
      ring_free_r <= ring_free_r - (fetch_start ? (RING_W + 1)'(fetch_head.pass.rows) : '0)
                                 + (c2_done_r ? (RING_W + 1)'(job_r.pass.rows) : '0);
      passes_ahead_r <= passes_ahead_r + 4'(fetch_start) - 4'(filter_start);
    end
  end

  always_ff @(posedge i_clk) begin
    if (filter_start) begin
      job_r <= filter_head;
    end
  end

  // weighting: stage c0 reads the first list's result, c1 weighs, c2 writes
  logic [PRED_ADDR_W-1:0] c0_addr;
  logic [PRED_ADDR_W-1:0] c1_addr_r;
  inter_row_t             c1_values_r;
  logic                   c1_done_r;
  logic [PRED_ADDR_W-1:0] c2_addr_r;
  inter_row_t             c2_values_r;
  logic                   c2_first_r;
  inter_row_t             first_q;
  inter_row_t             combined;

  assign c0_addr = {job_r.pass.chroma, filter_row, filter_strip};

  // first list of a bi-predicted plane, kept at intermediate precision
  nv_ram_1r1w #(
    .WIDTH(LANES * INTER_W),
    .DEPTH(PRED_DEPTH)
  ) u_first (
    .i_clk(i_clk),
    .i_rd_en(filter_valid && job_r.combine == COMBINE_SECOND),
    .i_rd_addr(c0_addr),
    .o_rd_data(first_q),
    .i_wr_en(c2_valid_r && c2_first_r),
    .i_wr_addr(c2_addr_r),
    .i_wr_data(c2_values_r)
  );

  // weighted sample prediction of one lane
  function automatic inter_t weigh(input combine_e mode, input logic weighted, input inter_t p0, input inter_t p1,
                                   input weight_t w0, input weight_t w1, input logic [1:0] comp,
                                   input logic [3:0] bit_depth, input logic [2:0] denom);
    logic signed [31:0] value;
    logic signed [31:0] weight0;
    logic signed [31:0] weight1;
    logic signed [31:0] offset0;
    logic signed [31:0] offset1;
    logic [4:0]         shift;
    logic [4:0]         log2wd;
    logic signed [31:0] max_value;
    shift     = 5'(4'd14 - bit_depth);
    log2wd    = 5'(denom) + shift;
    max_value = (32'sd1 <<< bit_depth) - 1;
    case (comp)
      2'd1: begin
        weight0 = 32'(w0.cb_weight);
        weight1 = 32'(w1.cb_weight);
        offset0 = 32'(w0.cb_offset) <<< (bit_depth - 4'd8);
        offset1 = 32'(w1.cb_offset) <<< (bit_depth - 4'd8);
      end
      2'd2: begin
        weight0 = 32'(w0.cr_weight);
        weight1 = 32'(w1.cr_weight);
        offset0 = 32'(w0.cr_offset) <<< (bit_depth - 4'd8);
        offset1 = 32'(w1.cr_offset) <<< (bit_depth - 4'd8);
      end
      default: begin
        weight0 = 32'(w0.luma_weight);
        weight1 = 32'(w1.luma_weight);
        offset0 = 32'(w0.luma_offset) <<< (bit_depth - 4'd8);
        offset1 = 32'(w1.luma_offset) <<< (bit_depth - 4'd8);
      end
    endcase
    if (mode == COMBINE_FIRST) begin
      return p0;
    end
    if (mode == COMBINE_UNI) begin
      if (weighted) begin
        value = ((32'(p0) * weight0 + (32'sd1 <<< (log2wd - 1'b1))) >>> log2wd) + offset0;
      end else begin
        value = (32'(p0) + (32'sd1 <<< (shift - 1'b1))) >>> shift;
      end
    end else if (weighted) begin
      value = (32'(p0) * weight0 + 32'(p1) * weight1 + ((offset0 + offset1 + 1) <<< log2wd)) >>> (log2wd + 1'b1);
    end else begin
      value = (32'(p0) + 32'(p1) + (32'sd1 <<< shift)) >>> (shift + 1'b1);
    end
    if (value < 0) begin
      return '0;
    end
    if (value > max_value) begin
      return inter_t'(max_value);
    end
    return inter_t'(value);
  endfunction

  always_comb begin
    weight_t uni_weight;
    uni_weight = job_r.uni_l1 ? job_r.weight_l1 : job_r.weight_l0;
    for (int i = 0; i < LANES; i++) begin
      logic [1:0] comp;
      comp = job_r.pass.chroma ? (i[0] ? 2'd2 : 2'd1) : 2'd0;
      if (job_r.combine == COMBINE_SECOND) begin
        combined[i] = weigh(job_r.combine, job_r.weighted, first_q[i], c1_values_r[i], job_r.weight_l0,
                            job_r.weight_l1, comp, job_r.pass.bit_depth, job_r.denom);
      end else begin
        combined[i] = weigh(job_r.combine, job_r.weighted, c1_values_r[i], '0, uni_weight, uni_weight, comp,
                            job_r.pass.bit_depth, job_r.denom);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
      c2_valid_r <= 1'b0;
      c1_done_r  <= 1'b0;
      c2_done_r  <= 1'b0;
    end else begin
      c1_valid_r <= filter_valid;
      c1_done_r  <= filter_done;
      c2_valid_r <= c1_valid_r;
      c2_done_r  <= c1_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c1_addr_r   <= c0_addr;
    c1_values_r <= filter_values;
    c2_addr_r   <= c1_addr_r;
    c2_values_r <= combined;
    c2_first_r  <= job_r.combine == COMBINE_FIRST;
  end

  // final samples, read out in raster order
  logic                   final_rd_en;
  logic [PRED_ADDR_W-1:0] final_rd_addr;
  logic [LANES*SAMPLE_W-1:0] final_q;
  logic [LANES*SAMPLE_W-1:0] final_wr;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      final_wr[SAMPLE_W*i +: SAMPLE_W] = SAMPLE_W'(c2_values_r[i]);
    end
  end

  nv_ram_1r1w #(
    .WIDTH(LANES * SAMPLE_W),
    .DEPTH(PRED_DEPTH)
  ) u_final (
    .i_clk(i_clk),
    .i_rd_en(final_rd_en),
    .i_rd_addr(final_rd_addr),
    .o_rd_data(final_q),
    .i_wr_en(c2_valid_r && !c2_first_r),
    .i_wr_addr(c2_addr_r),
    .i_wr_data(final_wr)
  );

  // read-out
  logic       out_reading;
  logic       out_chroma;

  nv_inter_out u_out_seq (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_job_valid(out_q_valid),
    .o_job_pop(out_q_pop),
    .i_job(out_head),
    .i_plane_done(c2_done_r && job_r.last_of_plane),
    .i_plane_chroma(job_r.pass.chroma),
    .o_plane_ready(plane_ready),
    .o_reading(out_reading),
    .o_chroma(out_chroma),
    .o_rd_en(final_rd_en),
    .o_rd_addr(final_rd_addr),
    .i_rd_data(final_q),
    .o_push(out_push),
    .i_ready(out_ready),
    .o_data(out_data)
  );

  logic unused_bits;
  assign unused_bits = ^{job_r.first_of_plane, cache_hit, cache_miss};

  // errors: a bus error on a reference read
  logic       err_valid_r;
  err_event_t err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= fetch_bus_error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_bus_error) begin
      err_r            <= '0;
      err_r.err_class  <= ERR_BUS;
      err_r.job        <= pic.job;
      err_r.slice_addr <= ctu_r.slice_addr_rs;
      err_r.ctb_addr   <= ctu_r.addr_rs;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

`ifndef SYNTHESIS
  property p_in_bound;
    @(posedge i_clk) disable iff (!i_rst_n) in_count <= ($clog2(IN_DEPTH+1))'(IN_DEPTH);
  endproperty
  assert property (p_in_bound);

  property p_pu_size;
    @(posedge i_clk) disable iff (!i_rst_n) state_r == I_PASSES |-> (pu_r.w <= 7'd64 && pu_r.h <= 7'd64 && pu_r.w != '0);
  endproperty
  assert property (p_pu_size);

  // ring rows are never over-committed
  property p_ring_bound;
    @(posedge i_clk) disable iff (!i_rst_n) ring_free_r <= (RING_W + 1)'(RING_ROWS);
  endproperty
  assert property (p_ring_bound);

  // the read-out never reads a plane that the filter is writing
  property p_plane_exclusive;
    @(posedge i_clk) disable iff (!i_rst_n)
      (out_reading && c2_valid_r && !c2_first_r) |-> job_r.pass.chroma != out_chroma;
  endproperty
  assert property (p_plane_exclusive);
`endif

endmodule
