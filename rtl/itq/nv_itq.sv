module nv_itq
  import nv_pkg::*;
  import nv_itq_pkg::*;
#(
  parameter int unsigned NUM_STREAMS = 16,
  parameter int unsigned MAX_PIC_WIDTH = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176,
  parameter int unsigned MAX_BIT_DEPTH = 10
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_tu_valid,
  output logic o_tu_ready,
  input  nv_pkg::tu_rec_t i_tu,
  output logic o_resid_valid,
  input  logic i_resid_ready,
  output nv_pkg::resid_rec_t o_resid,
  output logic o_err_valid,
  output nv_pkg::err_event_t o_err
);

  localparam int unsigned IN_DEPTH    = 2;
  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned TU_W        = $bits(tu_rec_t);
  localparam int unsigned RESID_W_ALL = $bits(resid_rec_t);
  localparam int unsigned ROW_W       = 8 * RESID_W;
  localparam int unsigned CLOSE_DELAY = 4;

  // input FIFO
  logic       in_valid;
  logic       in_pop;
  tu_rec_t    in_rec;
  logic [$clog2(IN_DEPTH+1)-1:0] in_count;

  nv_fifo #(
    .WIDTH(TU_W),
    .DEPTH(IN_DEPTH)
  ) u_in_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(i_tu_valid),
    .o_push_ready(o_tu_ready),
    .i_push_data(i_tu),
    .o_pop_valid(in_valid),
    .i_pop_ready(in_pop),
    .o_pop_data(in_rec),
    .o_count(in_count)
  );

  param_beat_t in_beat;
  tu_header_t  in_header;
  tu_coeff_t   in_group;
  tu_pcm_t     in_pcm;

  assign in_beat   = param_beat_t'(in_rec.payload[$bits(param_beat_t)-1:0]);
  assign in_header = tu_header_t'(in_rec.payload[$bits(tu_header_t)-1:0]);
  assign in_group  = tu_coeff_t'(in_rec.payload);
  assign in_pcm    = tu_pcm_t'(in_rec.payload[$bits(tu_pcm_t)-1:0]);

  // picture parameters: the whole record is kept, this unit reads some of its fields
  /* verilator lint_off UNUSEDSIGNAL */
  pic_param_t pic;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       pic_wr;

  assign pic_wr = in_valid && in_rec.kind == K_PIC;

  nv_param_shadow #(
    .RECORD_W($bits(pic_param_t))
  ) u_pic (
    .i_clk(i_clk),
    .i_wr(pic_wr),
    .i_index(in_beat.index),
    .i_word(in_beat.word),
    .o_record(pic)
  );

  // order queue: every output record except transform rows, in stream order
  logic        order_push;
  logic        order_ready;
  resid_rec_t  order_data;
  logic        order_valid;
  logic        order_pop;
  resid_rec_t  order_head;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;

  nv_fifo #(
    .WIDTH(RESID_W_ALL),
    .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(order_push),
    .o_push_ready(order_ready),
    .i_push_data(order_data),
    .o_pop_valid(order_valid),
    .i_pop_ready(order_pop),
    .o_pop_data(order_head),
    .o_count(order_count)
  );

  // parser state
  logic        tu_open_r;
  logic        tu_open_nxt;
  logic [1:0]  write_slot_r;
  logic [1:0]  write_slot_nxt;
  logic [2:0]  tu_log2_r;
  logic [QP_W-1:0] tu_qp_r;
  comp_e       tu_comp_r;
  logic        tu_intra_r;
  logic        tu_skip_r;
  logic        tu_bypass_r;
  logic [7:0]  pcm_left_r;
  logic [7:0]  pcm_left_nxt;
  logic [3:0]  pcm_shift_r;
  logic [CLOSE_DELAY-1:0] close_pipe_r;
  logic [1:0]  close_slot_r;

  logic [COEF_SLOTS-1:0] slot_busy;
  logic [1:0]  write_slot_next;

  logic        header_accept;
  logic        force_close;
  logic        group_issue;
  logic        list_valid;
  logic        list_ready;
  logic        header_transform;
  tu_desc_t    header_desc;
  resid_tu_t   header_resid;
  logic [3:0]  header_depth;
  logic [3:0]  header_pcm_depth;

  always_comb begin
    header_depth     = in_header.cmd.comp == COMP_Y ? pic.bit_depth_luma : pic.bit_depth_chroma;
    header_pcm_depth = in_header.cmd.comp == COMP_Y ? pic.pcm_bit_depth_luma : pic.pcm_bit_depth_chroma;
    header_transform = !in_header.cmd.pcm && in_header.cmd.cbf;

    header_desc.log2 = in_header.cmd.log2_size;
    if (in_header.cmd.transquant_bypass) begin
      header_desc.mode      = XFORM_IDENT;
      header_desc.row_shift = 4'd7;
    end else if (in_header.transform_skip) begin
      header_desc.mode      = XFORM_IDENT;
      header_desc.row_shift = 4'(5'd20 - 5'(header_depth));
    end else if (in_header.cmd.intra && in_header.cmd.comp == COMP_Y && in_header.cmd.log2_size == 3'd2) begin
      header_desc.mode      = XFORM_DST;
      header_desc.row_shift = 4'(5'd20 - 5'(header_depth));
    end else begin
      header_desc.mode      = XFORM_DCT;
      header_desc.row_shift = 4'(5'd20 - 5'(header_depth));
    end

    header_resid           = '0;
    header_resid.comp      = in_header.cmd.comp;
    header_resid.x         = in_header.cmd.x;
    header_resid.y         = in_header.cmd.y;
    header_resid.log2_size = in_header.cmd.log2_size;
    header_resid.pcm       = in_header.cmd.pcm;
    header_resid.zero      = !in_header.cmd.pcm && !header_transform;
  end

  assign write_slot_next = write_slot_r == 2'(COEF_SLOTS - 1) ? '0 : write_slot_r + 1'b1;

  // record dispatch
  always_comb begin
    logic [15:0] value;
    in_pop         = 1'b0;
    order_push     = 1'b0;
    order_data     = '0;
    header_accept  = 1'b0;
    force_close    = 1'b0;
    group_issue    = 1'b0;
    list_valid     = 1'b0;
    tu_open_nxt    = tu_open_r;
    write_slot_nxt = write_slot_r;
    pcm_left_nxt   = pcm_left_r;
    value          = '0;

    if (in_valid) begin
      case (in_rec.kind)
        K_PIC, K_SLICE: begin
          in_pop = 1'b1;
        end
        K_AUX: begin
          if (in_beat.aux == AUX_SCALING) begin
            list_valid = 1'b1;
            in_pop     = list_ready;
          end else begin
            in_pop = 1'b1;
          end
        end
        K_DATA: begin
          case (in_rec.beat_kind)
            TU_HEADER: begin
              if (tu_open_r) begin
                force_close    = 1'b1;
                tu_open_nxt    = 1'b0;
                write_slot_nxt = write_slot_next;
              end else if (order_ready && (!header_transform || !slot_busy[write_slot_r])) begin
                order_push           = 1'b1;
                order_data.kind      = K_DATA;
                order_data.beat_kind = RESID_TU;
                order_data.payload   = (8*RESID_W)'(header_resid);
                header_accept        = 1'b1;
                in_pop               = 1'b1;
                tu_open_nxt          = header_transform;
                pcm_left_nxt         = '0;
                if (in_header.cmd.pcm) begin
                  pcm_left_nxt = in_header.cmd.log2_size == 3'd2 ? 8'd2 : 8'(1 << (2 * in_header.cmd.log2_size - 3));
                end
              end
            end
            TU_COEFF: begin
              in_pop = 1'b1;
              if (tu_open_r) begin
                group_issue = 1'b1;
                if (in_group.last) begin
                  tu_open_nxt    = 1'b0;
                  write_slot_nxt = write_slot_next;
                end
              end
            end
            TU_PCM: begin
              if (pcm_left_r == '0) begin
                in_pop = 1'b1;
              end else if (order_ready) begin
                order_push           = 1'b1;
                order_data.kind      = K_DATA;
                order_data.beat_kind = RESID_ROW;
                for (int i = 0; i < 8; i++) begin
                  value = 16'({6'd0, in_pcm.sample[i]} << pcm_shift_r);
                  order_data.payload[16*i +: 16] = value;
                end
                in_pop       = 1'b1;
                pcm_left_nxt = pcm_left_r - 1'b1;
              end
            end
            default: begin
              in_pop = 1'b1;
            end
          endcase
        end
        default: begin
          // framing records close whatever TU an abort cut short
          if (tu_open_r) begin
            force_close    = 1'b1;
            tu_open_nxt    = 1'b0;
            write_slot_nxt = write_slot_next;
          end else if (order_ready) begin
            order_push         = 1'b1;
            order_data.kind    = in_rec.kind;
            order_data.payload = in_rec.payload[8*RESID_W-1:0];
            in_pop             = 1'b1;
            pcm_left_nxt       = '0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tu_open_r    <= 1'b0;
      write_slot_r <= '0;
      pcm_left_r   <= '0;
      close_pipe_r <= '0;
    end else begin
      tu_open_r    <= tu_open_nxt;
      write_slot_r <= write_slot_nxt;
      pcm_left_r   <= pcm_left_nxt;
      close_pipe_r <= {close_pipe_r[CLOSE_DELAY-2:0], force_close};
    end
  end

  always_ff @(posedge i_clk) begin
    if (header_accept) begin
      tu_log2_r   <= in_header.cmd.log2_size;
      tu_qp_r     <= in_header.cmd.qp;
      tu_comp_r   <= in_header.cmd.comp;
      tu_intra_r  <= in_header.cmd.intra;
      tu_skip_r   <= in_header.transform_skip;
      tu_bypass_r <= in_header.cmd.transquant_bypass;
      pcm_shift_r <= header_depth > header_pcm_depth ? header_depth - header_pcm_depth : 4'd0;
    end
    if (force_close) begin
      close_slot_r <= write_slot_r;
    end
  end

  // scaling and the coefficient buffer
  logic              scale_wr_en;
  logic [1:0]        scale_wr_slot;
  logic [2:0]        scale_wr_group_x;
  logic [2:0]        scale_wr_group_y;
  val16_t [3:0][3:0] scale_wr_data;
  logic              scale_wr_last;

  nv_itq_dequant u_dequant (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_list_valid(list_valid),
    .o_list_ready(list_ready),
    .i_list_index(in_beat.index[6:0]),
    .i_list_word(in_beat.word),
    .i_list_enabled(pic.scaling_list_enabled),
    .i_log2(tu_log2_r),
    .i_qp(tu_qp_r),
    .i_bit_depth(tu_comp_r == COMP_Y ? pic.bit_depth_luma : pic.bit_depth_chroma),
    .i_comp(tu_comp_r),
    .i_intra(tu_intra_r),
    .i_transform_skip(tu_skip_r),
    .i_bypass(tu_bypass_r),
    .i_slot(write_slot_r),
    .i_group_valid(group_issue),
    .i_group(in_group),
    .o_wr_en(scale_wr_en),
    .o_wr_slot(scale_wr_slot),
    .o_wr_group_x(scale_wr_group_x),
    .o_wr_group_y(scale_wr_group_y),
    .o_wr_data(scale_wr_data),
    .o_wr_last(scale_wr_last)
  );

  // the two passes, their buffers and the row queue
  logic             row_queue_valid;
  logic             row_queue_pop;
  logic [ROW_W-1:0] row_queue_head;

  nv_itq_xform u_xform (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_open(header_accept && header_transform),
    .i_open_slot(write_slot_r),
    .i_open_desc(header_desc),
    .o_slot_busy(slot_busy),
    .i_wr_en(scale_wr_en),
    .i_wr_slot(scale_wr_slot),
    .i_wr_group_x(scale_wr_group_x),
    .i_wr_group_y(scale_wr_group_y),
    .i_wr_data(scale_wr_data),
    .i_wr_last(scale_wr_last),
    .i_close(close_pipe_r[CLOSE_DELAY-1]),
    .i_close_slot(close_slot_r),
    .o_row_valid(row_queue_valid),
    .i_row_pop(row_queue_pop),
    .o_row(row_queue_head)
  );

  // output merge: transform rows are spliced in after their RESID_TU record
  logic [7:0]  rows_left_r;
  logic [7:0]  rows_left_nxt;
  logic        merge_valid;
  resid_rec_t  merge_rec;
  logic        skid_ready;
  resid_tu_t   order_tu;
  logic        order_transform;
  logic [2:0]  order_log2;

  assign order_tu        = resid_tu_t'(order_head.payload[$bits(resid_tu_t)-1:0]);
  assign order_transform = order_head.kind == K_DATA && order_head.beat_kind == RESID_TU && !order_tu.zero && !order_tu.pcm;
  assign order_log2      = order_tu.log2_size;

  always_comb begin
    rows_left_nxt = rows_left_r;
    order_pop     = 1'b0;
    row_queue_pop      = 1'b0;
    merge_rec     = order_head;
    if (rows_left_r != '0) begin
      merge_valid         = row_queue_valid;
      merge_rec.kind      = K_DATA;
      merge_rec.beat_kind = RESID_ROW;
      merge_rec.payload   = row_queue_head;
      if (row_queue_valid && skid_ready) begin
        row_queue_pop      = 1'b1;
        rows_left_nxt = rows_left_r - 1'b1;
      end
    end else begin
      merge_valid = order_valid;
      if (order_valid && skid_ready) begin
        order_pop = 1'b1;
        if (order_transform) begin
          rows_left_nxt = order_log2 == 3'd2 ? 8'd2 : 8'(1 << (2 * order_log2 - 3));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rows_left_r <= '0;
    end else begin
      rows_left_r <= rows_left_nxt;
    end
  end

  nv_skid #(
    .WIDTH(RESID_W_ALL)
  ) u_out_skid (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(merge_valid),
    .o_ready(skid_ready),
    .i_data(merge_rec),
    .o_valid(o_resid_valid),
    .i_ready(i_resid_ready),
    .o_data(o_resid)
  );

  // the unit finds no bitstream error of its own
  assign o_err_valid = 1'b0;
  assign o_err       = '0;

`ifndef SYNTHESIS
  property p_group_inside_tu;
    @(posedge i_clk) disable iff (!i_rst_n)
      group_issue |-> (int'(in_group.group_x) < (1 << (tu_log2_r - 3'd2)) && int'(in_group.group_y) < (1 << (tu_log2_r - 3'd2)));
  endproperty
  assert property (p_group_inside_tu);

  property p_resid_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_resid_valid && !i_resid_ready) |=> ($stable(o_resid) && o_resid_valid);
  endproperty
  assert property (p_resid_stable);

  property p_tu_hold;
    @(posedge i_clk) disable iff (!i_rst_n) (i_tu_valid && !o_tu_ready) |=> (i_tu_valid && $stable(i_tu));
  endproperty
  assume property (p_tu_hold);

  // every transformed block sits on its own size grid inside the CTB
  property p_order_tu_aligned;
    @(posedge i_clk) disable iff (!i_rst_n)
      (order_valid && order_transform)
        |-> (order_tu.comp != 2'd3 && (order_tu.x & 6'((1 << order_log2) - 1)) == '0
             && (order_tu.y & 6'((1 << order_log2) - 1)) == '0);
  endproperty
  assert property (p_order_tu_aligned);

  // num_groups is not used: five bits cannot count the 64 groups of a 32x32 block
  property p_empty_header;
    @(posedge i_clk) disable iff (!i_rst_n) (header_accept && !in_header.cmd.cbf) |-> in_header.num_groups == '0;
  endproperty
  assert property (p_empty_header);

  property p_pcm_last;
    @(posedge i_clk) disable iff (!i_rst_n)
      (in_valid && in_pop && in_rec.kind == K_DATA && in_rec.beat_kind == TU_PCM && pcm_left_r != '0)
        |-> (in_pcm.last == (pcm_left_r == 8'd1));
  endproperty
  assert property (p_pcm_last);

  property p_scaling_store_ready;
    @(posedge i_clk) disable iff (!i_rst_n) group_issue |-> list_ready;
  endproperty
  assert property (p_scaling_store_ready);

  property p_bit_depth_in_build;
    @(posedge i_clk) disable iff (!i_rst_n)
      header_accept |-> (int'(pic.bit_depth_luma) <= MAX_BIT_DEPTH && int'(pic.bit_depth_chroma) <= MAX_BIT_DEPTH);
  endproperty
  assert property (p_bit_depth_in_build);

  property p_counts_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) int'(in_count) <= IN_DEPTH && int'(order_count) <= ORDER_DEPTH;
  endproperty
  assert property (p_counts_in_range);
`endif

endmodule
