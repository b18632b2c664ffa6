module nv_ctu_intake
  import nv_pkg::*;
  import nv_ctu_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_slice_valid,
  output logic                  o_slice_ready,
  input  slice_rec_t            i_slice,
  output logic [PARAM_IDX_W-1:0] o_beat_index,
  output logic [PARAM_W-1:0]    o_beat_word,
  output logic                  o_pic_load,
  output logic                  o_slice_load,
  input  job_t                  i_job,
  input  ctb_addr_t             i_size_ctbs,
  input  logic [2:0]            i_log2_ctb,
  input  logic [QP_W-1:0]       i_slice_qp,
  input  slice_type_e           i_slice_type,
  input  logic                  i_weights_present,
  input  logic [4:0]            i_num_ref_l0,
  input  logic [4:0]            i_num_ref_l1,
  input  logic [8:0]            i_num_entry_points,
  input  ctb_addr_t             i_segment_addr_ts,
  input  ctb_pos_t              i_pos,
  output logic                  o_pos_init,
  output logic                  o_pos_step,
  input  logic                  i_killed,
  output logic                  o_pic_start,
  output logic                  o_seg_start,
  output logic                  o_skip_slice,
  output logic                  o_gap,
  input  logic                  i_seg_done,
  input  logic                  i_cu_ready,
  input  logic                  i_pred_ready,
  input  logic                  i_lf_ready,
  input  logic                  i_tu_ready,
  output logic                  o_cu_push,
  output cu_rec_t               o_cu,
  output logic                  o_pred_push,
  output pred_rec_t             o_pred,
  output logic                  o_lf_push,
  output lf_rec_t               o_lf,
  output logic                  o_tu_push,
  output tu_rec_t               o_tu,
  output logic                  o_stall,
  output logic                  o_entry_wr_en,
  output logic [8:0]            o_entry_wr_addr,
  output logic [31:0]           o_entry_wr_data,
  output logic                  o_line_rd_en,
  output logic                  o_line_wr_en,
  output logic                  o_progress_valid,
  output ctu_progress_t         o_progress,
  output logic                  o_conceal_query_valid,
  input  logic                  i_conceal_query_ready,
  output conceal_query_t        o_conceal_query,
  input  logic                  i_conceal_rsp_valid,
  input  conceal_rsp_t          i_conceal_rsp
);

  localparam int unsigned SLICE_FIFO_DEPTH = 4;

  typedef enum logic [3:0] {
    I_IDLE,
    I_SLICE_AUX,
    I_QUERY,
    I_QUERY_RSP,
    I_CONCEAL_CTU,
    I_CONCEAL_DATA,
    I_CONCEAL_LF,
    I_CONCEAL_END,
    I_DECODE,
    I_PIC_END_OUT
  } intake_state_e;

  slice_rec_t    head;
  logic          head_valid;
  logic          head_pop;
  logic [$clog2(SLICE_FIFO_DEPTH+1)-1:0] slice_count;
  intake_state_e state_r;
  intake_state_e state_nxt;
  logic          pos_pending_r;
  logic          pos_pending_nxt;
  logic          pic_end_r;
  logic          pic_end_nxt;
  logic          query_valid_r;
  logic          query_valid_nxt;
  logic          skip_slice_r;
  logic          skip_slice_nxt;
  logic          gap_r;
  logic          gap_nxt;
  ctb_addr_t     conceal_left_r;
  ctb_addr_t     conceal_left_nxt;
  logic [9:0]    aux_count_r;
  logic [9:0]    aux_count_nxt;
  logic [9:0]    aux_expected;
  logic [8:0]    entry_count_r;
  logic [8:0]    entry_count_nxt;
  logic [31:0]   entry_sum_r;
  logic [31:0]   entry_sum_nxt;
  logic          progress_valid_r;
  logic          progress_valid_nxt;
  ctu_progress_t progress_r;
  ctu_progress_t progress_nxt;
  logic          all_ready;
  ctu_info_t     conceal_info;
  cu_pu_t        conceal_cu;
  pred_cu_t      conceal_pred;
  lf_cu_t        conceal_lf;

  nv_fifo #(
    .WIDTH($bits(slice_rec_t)),
    .DEPTH(SLICE_FIFO_DEPTH)
  ) u_slice_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(i_slice_valid),
    .o_push_ready(o_slice_ready),
    .i_push_data(i_slice),
    .o_pop_valid(head_valid),
    .i_pop_ready(head_pop),
    .o_pop_data(head),
    .o_count(slice_count)
  );

  assign o_beat_index = head.beat.index;
  assign o_beat_word = head.beat.word;
  assign o_pic_load = head_valid && head_pop && head.kind == K_PIC;
  assign o_slice_load = head_valid && head_pop && head.kind == K_SLICE;
  assign all_ready = i_cu_ready && i_pred_ready && i_lf_ready && i_tu_ready;

  // weights and entry points that follow the segment's parameter beats
  always_comb begin
    aux_expected = 10'(i_num_entry_points);
    if (i_weights_present) begin
      aux_expected = aux_expected + 10'(i_num_ref_l0) + (i_slice_type == SLICE_B ? 10'(i_num_ref_l1) : 10'd0);
    end
  end

  // records of a concealed CTU
  always_comb begin
    conceal_info = '0;
    conceal_info.job = i_job;
    conceal_info.ctb_x = i_pos.x;
    conceal_info.ctb_y = i_pos.y;
    conceal_info.addr_rs = i_pos.rs;
    conceal_info.addr_ts = i_pos.ts;
    conceal_info.slice_addr_rs = '1;
    conceal_info.tile_idx = i_pos.tile_idx;
    conceal_info.concealed = 1'b1;
    conceal_info.first_in_tile = i_pos.ts == i_pos.tile_first_ts;
    conceal_info.last_in_pic = i_pos.ts + 1'b1 == i_size_ctbs;
    conceal_info.tile_left = i_pos.x == i_pos.col_start && i_pos.x != '0;
    conceal_info.tile_top = i_pos.y == i_pos.row_start && i_pos.y != '0;
    conceal_cu = '0;
    conceal_cu.log2_cb = i_log2_ctb;
    conceal_cu.pred_mode = PRED_INTER;
    conceal_cu.part_mode = PART_2NX2N;
    conceal_cu.pu_w = 7'd1 << i_log2_ctb;
    conceal_cu.pu_h = 7'd1 << i_log2_ctb;
    conceal_cu.inter_dir = 2'd1;
    conceal_cu.last_in_cu = 1'b1;
    conceal_pred = '0;
    conceal_pred.log2_size = i_log2_ctb;
    conceal_pred.pred_mode = PRED_INTER;
    conceal_pred.part_mode = PART_2NX2N;
    conceal_pred.luma_mode_0 = MODE_DC;
    conceal_pred.luma_mode_1 = MODE_DC;
    conceal_pred.luma_mode_2 = MODE_DC;
    conceal_pred.luma_mode_3 = MODE_DC;
    conceal_lf = '0;
    conceal_lf.log2_size = i_log2_ctb;
    conceal_lf.qp_y = i_slice_qp;
  end

  always_comb begin
    state_nxt = state_r;
    pos_pending_nxt = pos_pending_r;
    pic_end_nxt = pic_end_r;
    query_valid_nxt = query_valid_r;
    skip_slice_nxt = skip_slice_r;
    gap_nxt = gap_r;
    conceal_left_nxt = conceal_left_r;
    aux_count_nxt = aux_count_r;
    entry_count_nxt = entry_count_r;
    entry_sum_nxt = entry_sum_r;
    progress_valid_nxt = 1'b0;
    progress_nxt = progress_r;
    head_pop = 1'b0;
    o_pos_init = 1'b0;
    o_pos_step = 1'b0;
    o_pic_start = 1'b0;
    o_seg_start = 1'b0;
    o_cu_push = 1'b0;
    o_pred_push = 1'b0;
    o_lf_push = 1'b0;
    o_tu_push = 1'b0;
    o_cu = '0;
    o_pred = '0;
    o_lf = '0;
    o_tu = '0;
    o_stall = 1'b0;
    o_entry_wr_en = 1'b0;
    o_line_rd_en = 1'b0;
    o_line_wr_en = 1'b0;

    case (state_r)
      I_IDLE: begin
        if (head_valid) begin
          case (head.kind)
            K_PIC: begin
              if (all_ready) begin
                head_pop = 1'b1;
                o_cu_push = 1'b1;
                o_pred_push = 1'b1;
                o_lf_push = 1'b1;
                o_tu_push = 1'b1;
                o_cu = '{kind: K_PIC, payload: CU_PAYLOAD_W'(head.beat)};
                o_pred = '{kind: K_PIC, beat_kind: PRED_CU, payload: FRAME_W'(head.beat)};
                o_lf = '{kind: K_PIC, beat_kind: LF_SAO, payload: LF_PAYLOAD_W'(head.beat)};
                o_tu = '{kind: K_PIC, beat_kind: TU_HEADER, payload: TU_PAYLOAD_W'(head.beat)};
                if (head.beat.index == '0) begin
                  pos_pending_nxt = 1'b1;
                  o_pic_start = 1'b1;
                end
              end else begin
                o_stall = 1'b1;
              end
            end
            K_AUX: begin
              if (head.beat.aux == AUX_SCALING) begin
                if (i_tu_ready) begin
                  head_pop = 1'b1;
                  o_tu_push = 1'b1;
                  o_tu = '{kind: K_AUX, beat_kind: TU_HEADER, payload: TU_PAYLOAD_W'(head.beat)};
                end else begin
                  o_stall = 1'b1;
                end
              end else begin
                head_pop = 1'b1;
              end
            end
            K_SLICE: begin
              if (i_cu_ready && i_lf_ready) begin
                head_pop = 1'b1;
                o_cu_push = 1'b1;
                o_lf_push = 1'b1;
                o_cu = '{kind: K_SLICE, payload: CU_PAYLOAD_W'(head.beat)};
                o_lf = '{kind: K_SLICE, beat_kind: LF_SAO, payload: LF_PAYLOAD_W'(head.beat)};
                if (head.beat.index == '0) begin
                  entry_count_nxt = '0;
                  entry_sum_nxt = '0;
                  aux_count_nxt = '0;
                end
                if (32'(head.beat.index) == SLICE_PARAM_BEATS - 1) begin
                  state_nxt = I_SLICE_AUX;
                end
              end else begin
                o_stall = 1'b1;
              end
            end
            K_PIC_END: begin
              head_pop = 1'b1;
              pic_end_nxt = 1'b1;
              query_valid_nxt = 1'b1;
              state_nxt = I_QUERY;
            end
            default: begin
              head_pop = 1'b1;
            end
          endcase
          // the first CTU of the picture is placed once every K_PIC beat is in
          if (pos_pending_r && head.kind inside {K_SLICE, K_PIC_END}) begin
            pos_pending_nxt = 1'b0;
            o_pos_init = 1'b1;
          end
        end
      end

      I_SLICE_AUX: begin
        if (aux_count_r == aux_expected || (head_valid && head.kind != K_AUX)) begin
          pic_end_nxt = 1'b0;
          if (i_killed) begin
            o_seg_start = 1'b1;
            state_nxt = I_DECODE;
          end else begin
            query_valid_nxt = 1'b1;
            state_nxt = I_QUERY;
          end
        end else if (head_valid) begin
          if (head.beat.aux == AUX_WEIGHT) begin
            if (i_cu_ready) begin
              head_pop = 1'b1;
              o_cu_push = 1'b1;
              o_cu = '{kind: K_AUX, payload: CU_PAYLOAD_W'(head.beat)};
              aux_count_nxt = aux_count_r + 1'b1;
            end else begin
              o_stall = 1'b1;
            end
          end else begin
            head_pop = 1'b1;
            aux_count_nxt = aux_count_r + 1'b1;
            if (head.beat.aux == AUX_ENTRY) begin
              o_entry_wr_en = 1'b1;
              entry_sum_nxt = entry_sum_r + 32'(head.beat.word);
              entry_count_nxt = entry_count_r + 1'b1;
            end
          end
        end
      end

      I_QUERY: begin
        if (i_conceal_query_ready) begin
          query_valid_nxt = 1'b0;
          state_nxt = I_QUERY_RSP;
        end
      end

      I_QUERY_RSP: begin
        if (i_conceal_rsp_valid) begin
          conceal_left_nxt = i_conceal_rsp.count;
          skip_slice_nxt = i_conceal_rsp.skip_slice;
          gap_nxt = !pic_end_r && i_conceal_rsp.count != '0;
          state_nxt = I_CONCEAL_CTU;
        end
      end

      // concealed CTUs from the next expected one
      I_CONCEAL_CTU: begin
        if (conceal_left_r == '0 || i_pos.ts >= i_size_ctbs) begin
          if (pic_end_r) begin
            state_nxt = I_PIC_END_OUT;
          end else begin
            o_seg_start = 1'b1;
            state_nxt = I_DECODE;
          end
        end else if (all_ready) begin
          o_cu_push = 1'b1;
          o_pred_push = 1'b1;
          o_lf_push = 1'b1;
          o_tu_push = 1'b1;
          o_cu = '{kind: K_CTU, payload: CU_PAYLOAD_W'(conceal_info)};
          o_pred = '{kind: K_CTU, beat_kind: PRED_CU, payload: FRAME_W'(conceal_info)};
          o_lf = '{kind: K_CTU, beat_kind: LF_SAO, payload: LF_PAYLOAD_W'(conceal_info)};
          o_tu = '{kind: K_CTU, beat_kind: TU_HEADER, payload: TU_PAYLOAD_W'(conceal_info)};
          state_nxt = I_CONCEAL_DATA;
        end else begin
          o_stall = 1'b1;
        end
      end
      // the entry above the concealed CTB is read before I_CONCEAL_END overwrites it, because it is the up-left
      // neighbour of the CTB that follows
      I_CONCEAL_DATA: begin
        o_line_rd_en = 1'b1;
        if (i_cu_ready && i_pred_ready && i_lf_ready) begin
          o_cu_push = 1'b1;
          o_pred_push = 1'b1;
          o_lf_push = 1'b1;
          o_cu = '{kind: K_DATA, payload: CU_PAYLOAD_W'(conceal_cu)};
          o_pred = '{kind: K_DATA, beat_kind: PRED_CU, payload: FRAME_W'(conceal_pred)};
          o_lf = '{kind: K_DATA, beat_kind: LF_SAO, payload: '0};
          state_nxt = I_CONCEAL_LF;
        end else begin
          o_stall = 1'b1;
        end
      end
      I_CONCEAL_LF: begin
        if (i_lf_ready) begin
          o_lf_push = 1'b1;
          o_lf = '{kind: K_DATA, beat_kind: LF_CU, payload: LF_PAYLOAD_W'(conceal_lf)};
          state_nxt = I_CONCEAL_END;
        end else begin
          o_stall = 1'b1;
        end
      end
      I_CONCEAL_END: begin
        if (all_ready) begin
          o_cu_push = 1'b1;
          o_pred_push = 1'b1;
          o_lf_push = 1'b1;
          o_tu_push = 1'b1;
          o_cu = '{kind: K_CTU_END, payload: '0};
          o_pred = '{kind: K_CTU_END, beat_kind: PRED_CU, payload: '0};
          o_lf = '{kind: K_CTU_END, beat_kind: LF_SAO, payload: '0};
          o_tu = '{kind: K_CTU_END, beat_kind: TU_HEADER, payload: '0};
          o_line_wr_en = 1'b1;
          progress_valid_nxt = 1'b1;
          progress_nxt = '{job: i_job, addr_ts: i_pos.ts, concealed: 1'b1, pic_end: 1'b0};
          o_pos_step = 1'b1;
          conceal_left_nxt = conceal_left_r - 1'b1;
          state_nxt = I_CONCEAL_CTU;
        end else begin
          o_stall = 1'b1;
        end
      end

      I_DECODE: begin
        if (i_seg_done) begin
          state_nxt = I_IDLE;
        end
      end

      I_PIC_END_OUT: begin
        if (all_ready) begin
          o_cu_push = 1'b1;
          o_pred_push = 1'b1;
          o_lf_push = 1'b1;
          o_tu_push = 1'b1;
          o_cu = '{kind: K_PIC_END, payload: '0};
          o_pred = '{kind: K_PIC_END, beat_kind: PRED_CU, payload: '0};
          o_lf = '{kind: K_PIC_END, beat_kind: LF_SAO, payload: '0};
          o_tu = '{kind: K_PIC_END, beat_kind: TU_HEADER, payload: '0};
          progress_valid_nxt = 1'b1;
          progress_nxt = '{job: i_job, addr_ts: i_pos.ts, concealed: 1'b0, pic_end: 1'b1};
          pic_end_nxt = 1'b0;
          pos_pending_nxt = 1'b0;
          state_nxt = I_IDLE;
        end else begin
          o_stall = 1'b1;
        end
      end

      default: begin
        state_nxt = I_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= I_IDLE;
      pos_pending_r <= 1'b0;
      pic_end_r <= 1'b0;
      query_valid_r <= 1'b0;
      skip_slice_r <= 1'b0;
      gap_r <= 1'b0;
      conceal_left_r <= '0;
      aux_count_r <= '0;
      entry_count_r <= '0;
      entry_sum_r <= '0;
      progress_valid_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      pos_pending_r <= pos_pending_nxt;
      pic_end_r <= pic_end_nxt;
      query_valid_r <= query_valid_nxt;
      skip_slice_r <= skip_slice_nxt;
      gap_r <= gap_nxt;
      conceal_left_r <= conceal_left_nxt;
      aux_count_r <= aux_count_nxt;
      entry_count_r <= entry_count_nxt;
      entry_sum_r <= entry_sum_nxt;
      progress_valid_r <= progress_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    progress_r <= progress_nxt;
  end

  assign o_skip_slice = skip_slice_r;
  assign o_gap = gap_r;
  assign o_entry_wr_addr = entry_count_r;
  assign o_entry_wr_data = entry_sum_nxt;
  assign o_progress_valid = progress_valid_r;
  assign o_progress = progress_r;
  assign o_conceal_query_valid = query_valid_r && state_r == I_QUERY;
  // a segment asks with its own address, so the CTUs up to it are concealed and the segment is decoded; asking
  // with the next expected CTU concealed nothing, and the decoder then gave the segment back
  assign o_conceal_query = '{job: i_job,
                             next_ts: pic_end_r ? i_pos.ts : i_segment_addr_ts,
                             size_ctbs: i_size_ctbs,
                             pic_end: pic_end_r};

`ifndef SYNTHESIS
  property p_slice_fifo_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(slice_count) <= SLICE_FIFO_DEPTH;
  endproperty
  assert property (p_slice_fifo_bound);

  property p_query_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_conceal_query_valid && !i_conceal_query_ready) |=> (o_conceal_query_valid && $stable(o_conceal_query));
  endproperty
  assert property (p_query_held);

  property p_concealed_in_picture;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == I_CONCEAL_END) |-> (i_pos.ts < i_size_ctbs && i_pos.x < i_pos.col_end && i_pos.y < i_pos.row_end);
  endproperty
  assert property (p_concealed_in_picture);

  property p_entry_bound;
    @(posedge i_clk) disable iff (!i_rst_n) o_entry_wr_en |-> (entry_count_r < 9'(i_num_entry_points));
  endproperty
  assert property (p_entry_bound);
`endif

endmodule
