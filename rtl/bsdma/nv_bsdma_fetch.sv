module nv_bsdma_fetch #(
    parameter int unsigned CREDITS         = 4,
    parameter int unsigned QUEUE_BEATS     = 32,
    parameter int unsigned MAX_BURST_BEATS = 8,
    parameter bit          REPORT          = 1'b1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_start_valid,
    output logic                           o_start_ready,
    input  nv_pkg::job_t                   i_start_job,
    input  nv_pkg::addr_t                  i_start_desc,
    input  logic                           i_start_killed,
    input  logic                           i_kill_valid,
    input  nv_pkg::job_t                   i_kill,
    output logic                           o_desc_req_valid,
    input  logic                           i_desc_req_ready,
    output nv_axi_pkg::mem_rd_req_t        o_desc_req,
    input  logic                           i_desc_rsp_valid,
    input  nv_axi_pkg::mem_rd_data_t       i_desc_rsp,
    output logic                           o_bs_req_valid,
    input  logic                           i_bs_req_ready,
    output nv_axi_pkg::mem_rd_req_t        o_bs_req,
    input  logic                           i_bs_rsp_valid,
    input  nv_axi_pkg::mem_rd_data_t       i_bs_rsp,
    output logic                           o_lanes_valid,
    output nv_bsdma_pkg::lanes_t           o_lanes,
    input  logic                     [2:0] i_take_bytes,
    input  logic                           i_take_marker,
    output logic                           o_err_valid,
    output nv_pkg::err_event_t             o_err
);

  import nv_pkg::*;
  import nv_axi_pkg::*;
  import nv_bsdma_pkg::*;

  localparam int unsigned QCOUNT_W = $clog2(QUEUE_BEATS + 1);
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned BURST_W = $clog2(MAX_BURST_BEATS + 1);
  localparam int unsigned PAGE_W = 12 - BYTE_IDX_W;

  typedef enum logic [1:0] {
    J_IDLE,
    J_RUN,
    J_REPORT,
    J_DRAIN
  } job_state_e;

  typedef struct packed {
    logic [BYTE_IDX_W-1:0] lo;
    logic [BYTE_IDX_W-1:0] hi;
    logic [OFFSET_W-1:0]   offset;
  } read_info_t;

  job_state_e                           state_r;
  job_t                                 job_r;
  logic                                 killed_r;
  logic                                 kill_hit;
  logic                                 start_killed;

  // descriptor walk
  logic                                 desc_req_valid_r;
  addr_t                                desc_req_addr_r;
  logic                                 desc_wait_r;
  logic                                 desc_end_r;
  logic                                 desc_limit_r;
  logic        [        DESC_CNT_W-1:0] desc_count_r;
  addr_t                                desc_next_r;
  logic                                 hold_valid_r;
  addr_t                                hold_addr_r;
  logic        [             LEN_W-1:0] hold_len_r;
  logic                                 hold_last_r;
  logic                                 desc_issue;
  logic                                 desc_rsp_ok;

  // buffer being read
  logic                                 buf_active_r;
  addr_t                                buf_addr_r;
  logic        [               LEN_W:0] buf_span_r;
  logic                                 buf_last_r;
  logic        [          OFFSET_W-1:0] end_offset_r;
  logic        [          OFFSET_W-1:0] read_offset_r;
  logic                                 buf_load;
  logic                                 buf_finish;

  // read requests
  logic                                 req_valid_r;
  mem_rd_req_t                          req_r;
  logic        [          CREDIT_W-1:0] inflight_r;
  logic        [          QCOUNT_W-1:0] reserved_r;
  logic                                 req_load;
  logic        [        BYTE_IDX_W-1:0] first_byte;
  logic        [              PAGE_W:0] page_beats;
  logic        [           BURST_W-1:0] need_beats;
  logic        [           BURST_W-1:0] burst_beats;
  logic        [BYTE_IDX_W+BURST_W-1:0] burst_bytes;
  logic                                 burst_ends_buffer;
  logic        [        BYTE_IDX_W-1:0] last_hi;
  logic        [            QCOUNT_W:0] free_beats;

  // returning beats
  read_info_t                           info_head;
  logic                                 info_valid;
  logic                                 info_push_ready;
  logic        [          CREDIT_W-1:0] info_count;
  logic                                 first_beat_r;
  logic                                 beat_error_r;
  logic                                 beat_last;
  logic                                 queue_push;
  beat_t                                queue_beat;
  logic        [          QCOUNT_W-1:0] queue_count;
  logic                                 marker_push;
  logic                                 data_error;

  // unpacking
  logic                                 head_valid;
  beat_t                                head_beat;
  logic                                 head_pop;
  logic                                 started_r;
  logic        [        BYTE_IDX_W-1:0] byte_ptr_r;
  logic        [        BYTE_IDX_W-1:0] cur_ptr;
  logic        [          BYTE_IDX_W:0] beat_left;

  logic                                 err_valid_r;
  err_event_t                           err_r;

  assign kill_hit = i_kill_valid && i_kill == job_r && state_r != J_IDLE;
  assign start_killed = i_start_killed || (i_kill_valid && i_kill == i_start_job);
  assign o_start_ready = state_r == J_IDLE;

  // descriptor requests, one outstanding
  assign desc_issue = state_r == J_RUN && !killed_r && !kill_hit && !desc_end_r && !desc_req_valid_r
                      && !desc_wait_r && !hold_valid_r
                      && desc_count_r != DESC_CNT_W'(MAX_DESCRIPTORS);
  assign desc_rsp_ok = desc_wait_r && i_desc_rsp_valid && state_r == J_RUN && !killed_r
                       && !i_desc_rsp.error;

  assign o_desc_req_valid = desc_req_valid_r;
  assign o_desc_req.job = job_r;
  assign o_desc_req.sub_id = '0;
  assign o_desc_req.addr = {desc_req_addr_r[ADDR_W-1:BYTE_IDX_W], BYTE_IDX_W'(0)};
  assign o_desc_req.len = '0;

  // burst sizing from the span between the beat-aligned read address and the buffer's end
  assign first_byte = buf_addr_r[BYTE_IDX_W-1:0];
  assign page_beats = (PAGE_W + 1)'(1 << PAGE_W) - {1'b0, buf_addr_r[11:BYTE_IDX_W]};

  always_comb begin
    logic [BYTE_IDX_W+BURST_W:0] small_span;
    small_span = (BYTE_IDX_W + BURST_W + 1)'(buf_span_r) + (BYTE_IDX_W + BURST_W + 1)'(BEAT_BYTES - 1);
    if (buf_span_r > (LEN_W + 1)'(MAX_BURST_BEATS * BEAT_BYTES)) begin
      need_beats = BURST_W'(MAX_BURST_BEATS);
    end else begin
      need_beats = BURST_W'(small_span >> BYTE_IDX_W);
    end
    if ((PAGE_W + 1)'(need_beats) > page_beats) begin
      burst_beats = BURST_W'(page_beats);
    end else begin
      burst_beats = need_beats;
    end
    burst_bytes       = {burst_beats, BYTE_IDX_W'(0)};
    burst_ends_buffer = (LEN_W + 1)'(burst_bytes) >= buf_span_r;
    last_hi           = buf_span_r[BYTE_IDX_W-1:0] - 1'b1;
  end

  assign free_beats = (QCOUNT_W + 1)'(QUEUE_BEATS) - (QCOUNT_W + 1)'(queue_count)
                      - (QCOUNT_W + 1)'(reserved_r);
  assign req_load   = state_r == J_RUN && !killed_r && !kill_hit && buf_active_r
                      && buf_span_r != '0 && (!req_valid_r || i_bs_req_ready)
                      && inflight_r != CREDIT_W'(CREDITS) && info_push_ready
                      && (QCOUNT_W + 1)'(burst_beats) <= free_beats;
  assign buf_finish = state_r == J_RUN && buf_active_r && buf_span_r == '0;
  assign buf_load = state_r == J_RUN && !killed_r && !buf_active_r && hold_valid_r;

  assign o_bs_req_valid = req_valid_r;
  assign o_bs_req = req_r;

  // returning beats: the first of a read starts at lo, the last of a buffer ends at hi
  assign beat_last = i_bs_rsp_valid && i_bs_rsp.last;
  assign queue_push = (i_bs_rsp_valid && !killed_r) || marker_push;
  assign data_error = REPORT && beat_last && !killed_r && (beat_error_r || i_bs_rsp.error);

  always_comb begin
    queue_beat     = '0;
    queue_beat.job = job_r;
    if (marker_push) begin
      queue_beat.marker = 1'b1;
    end else begin
      queue_beat.data = i_bs_rsp.data;
      queue_beat.lo   = first_beat_r ? info_head.lo : '0;
      queue_beat.hi   = i_bs_rsp.last ? info_head.hi : BYTE_IDX_W'(BEAT_BYTES - 1);
    end
  end

  assign marker_push = state_r == J_DRAIN && inflight_r == '0 && !desc_req_valid_r && !desc_wait_r
                       && free_beats != '0;

  nv_fifo #(
      .WIDTH($bits(read_info_t)),
      .DEPTH(CREDITS)
  ) u_info (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(req_load),
      .o_push_ready(info_push_ready),
      .i_push_data({
        first_byte,
        burst_ends_buffer ? last_hi : BYTE_IDX_W'(BEAT_BYTES - 1),
        read_offset_r + OFFSET_W'(first_byte)
      }),
      .o_pop_valid(info_valid),
      .i_pop_ready(beat_last),
      .o_pop_data(info_head),
      .o_count(info_count)
  );

  nv_bsdma_beatq #(
      .DEPTH(QUEUE_BEATS)
  ) u_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(queue_push),
      .i_push_beat(queue_beat),
      .o_pop_valid(head_valid),
      .i_pop(head_pop),
      .o_pop_beat(head_beat),
      .o_count(queue_count)
  );

  // job sequencing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= J_IDLE;
      job_r            <= '0;
      killed_r         <= 1'b0;
      desc_req_valid_r <= 1'b0;
      desc_wait_r      <= 1'b0;
      desc_end_r       <= 1'b0;
      desc_limit_r     <= 1'b0;
      desc_count_r     <= '0;
      hold_valid_r     <= 1'b0;
      buf_active_r     <= 1'b0;
      req_valid_r      <= 1'b0;
      inflight_r       <= '0;
      reserved_r       <= '0;
      first_beat_r     <= 1'b1;
      beat_error_r     <= 1'b0;
      err_valid_r      <= 1'b0;
    end else begin
      if (kill_hit) begin
        killed_r <= 1'b1;
      end

      case (state_r)
        J_IDLE: begin
          if (i_start_valid) begin
            job_r        <= i_start_job;
            killed_r     <= start_killed;
            desc_end_r   <= 1'b0;
            desc_limit_r <= 1'b0;
            desc_count_r <= '0;
            hold_valid_r <= 1'b0;
            buf_active_r <= 1'b0;
            state_r      <= start_killed ? J_DRAIN : J_RUN;
          end
        end
        J_RUN: begin
          if (killed_r || kill_hit) begin
            state_r <= J_DRAIN;
          end else if (buf_finish) begin
            buf_active_r <= 1'b0;
            if (buf_last_r) begin
              state_r <= J_DRAIN;
            end
          end else if (!buf_active_r && !hold_valid_r && desc_end_r) begin
            state_r <= REPORT ? J_REPORT : J_DRAIN;
          end
          if (buf_load) begin
            buf_active_r <= 1'b1;
          end
        end
        J_REPORT: begin
          if (!data_error) begin
            state_r <= J_DRAIN;
          end
        end
        J_DRAIN: begin
          if (marker_push) begin
            state_r <= J_IDLE;
          end
        end
        default: state_r <= J_IDLE;
      endcase

      // descriptor walk
      if (desc_issue) begin
        desc_req_valid_r <= 1'b1;
      end else if (desc_req_valid_r && i_desc_req_ready) begin
        desc_req_valid_r <= 1'b0;
      end
      if (desc_req_valid_r && i_desc_req_ready) begin
        desc_wait_r <= 1'b1;
      end else if (desc_wait_r && i_desc_rsp_valid) begin
        desc_wait_r <= 1'b0;
      end
      if (state_r == J_RUN && !desc_end_r && !desc_req_valid_r && !desc_wait_r && !hold_valid_r
          && desc_count_r == DESC_CNT_W'(MAX_DESCRIPTORS)) begin
        desc_end_r   <= 1'b1;
        desc_limit_r <= 1'b1;
      end
      if (desc_wait_r && i_desc_rsp_valid && state_r == J_RUN && !killed_r && i_desc_rsp.error) begin
        desc_end_r <= 1'b1;
      end
      if (desc_rsp_ok) begin
        hold_valid_r <= 1'b1;
        desc_count_r <= desc_count_r + 1'b1;
        if (i_desc_rsp.data[DESC_FLAG_LSB]) begin
          desc_end_r <= 1'b1;
        end
      end else if (buf_load) begin
        hold_valid_r <= 1'b0;
      end

      // read requests and credits
      if (req_load) begin
        req_valid_r <= 1'b1;
      end else if (i_bs_req_ready) begin
        req_valid_r <= 1'b0;
      end
      inflight_r <= inflight_r + CREDIT_W'(req_load) - CREDIT_W'(beat_last);
      reserved_r <= reserved_r + (req_load ? QCOUNT_W'(burst_beats) : '0) - QCOUNT_W'(i_bs_rsp_valid);
      if (i_bs_rsp_valid) begin
        first_beat_r <= i_bs_rsp.last;
        beat_error_r <= !i_bs_rsp.last && (beat_error_r || i_bs_rsp.error);
      end

      // one error event a cycle: a data error wins and a descriptor error waits
      err_valid_r <= data_error || (REPORT && state_r == J_REPORT);
    end
  end

  // datapath registers
  always_ff @(posedge i_clk) begin
    if (desc_issue) begin
      desc_req_addr_r <= desc_next_r;
    end
    if (state_r == J_IDLE && i_start_valid) begin
      desc_next_r  <= i_start_desc;
      end_offset_r <= '0;
    end
    if (desc_rsp_ok) begin
      hold_addr_r <= i_desc_rsp.data[DESC_ADDR_LSB+:ADDR_W];
      hold_len_r  <= i_desc_rsp.data[DESC_LEN_LSB+:LEN_W];
      hold_last_r <= i_desc_rsp.data[DESC_FLAG_LSB];
      desc_next_r <= i_desc_rsp.data[DESC_NEXT_LSB+:ADDR_W];
    end
    if (buf_load) begin
      buf_addr_r <= hold_addr_r;
      buf_span_r    <= hold_len_r == '0 ? '0 : {1'b0, hold_len_r} + (LEN_W + 1)'(hold_addr_r[BYTE_IDX_W-1:0]);
      buf_last_r <= hold_last_r;
      read_offset_r <= end_offset_r - OFFSET_W'(hold_addr_r[BYTE_IDX_W-1:0]);
      end_offset_r <= end_offset_r + hold_len_r;
    end
    if (req_load) begin
      req_r.job <= job_r;
      req_r.sub_id <= '0;
      req_r.addr <= {buf_addr_r[ADDR_W-1:BYTE_IDX_W], BYTE_IDX_W'(0)};
      req_r.len <= 4'(burst_beats - 1'b1);
      buf_addr_r <= {
        buf_addr_r[ADDR_W-1:BYTE_IDX_W] + (ADDR_W - BYTE_IDX_W)'(burst_beats), BYTE_IDX_W'(0)
      };
      buf_span_r <= burst_ends_buffer ? '0 : buf_span_r - (LEN_W + 1)'(burst_bytes);
      read_offset_r <= read_offset_r + OFFSET_W'(burst_bytes);
    end
    if (data_error) begin
      err_r            <= '0;
      err_r.err_class  <= ERR_BUS;
      err_r.detail     <= DETAIL_DATA_ERROR;
      err_r.job        <= job_r;
      err_r.nal_offset <= info_head.offset;
    end else if (state_r == J_REPORT) begin
      err_r            <= '0;
      err_r.err_class  <= ERR_BUS;
      err_r.detail     <= desc_limit_r ? DETAIL_DESC_LIMIT : DETAIL_DESC_ERROR;
      err_r.job        <= job_r;
      err_r.nal_offset <= end_offset_r;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

  // unpacking: four bytes a cycle from the head beat
  assign cur_ptr     = started_r ? byte_ptr_r : head_beat.lo;
  assign beat_left   = {1'b0, head_beat.hi} - {1'b0, cur_ptr} + 1'b1;

  always_comb begin
    o_lanes        = '0;
    o_lanes.marker = head_beat.marker;
    o_lanes.job    = head_beat.job;
    if (!head_beat.marker) begin
      o_lanes.count = beat_left > (BYTE_IDX_W + 1)'(LANES) ? 3'(LANES) : 3'(beat_left);
      for (int lane = 0; lane < LANES; lane++) begin
        o_lanes.bytes[8*lane+:8] = head_beat.data[8*(BYTE_IDX_W'(cur_ptr+BYTE_IDX_W'(lane)))+:8];
      end
    end
  end

  assign o_lanes_valid = head_valid;
  assign head_pop = head_valid && (head_beat.marker ? i_take_marker
                                   : (BYTE_IDX_W + 1)'(i_take_bytes) == beat_left);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else if (head_pop) begin
      started_r <= 1'b0;
    end else if (head_valid && i_take_bytes != '0) begin
      started_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_valid && i_take_bytes != '0) begin
      byte_ptr_r <= cur_ptr + BYTE_IDX_W'(i_take_bytes);
    end
  end

  logic unused_bits;
  assign unused_bits = ^{i_desc_rsp.sub_id, i_desc_rsp.last, i_bs_rsp.sub_id, desc_req_addr_r[BYTE_IDX_W-1:0],
                         info_count};

`ifndef SYNTHESIS
  property p_credits;
    @(posedge i_clk) disable iff (!i_rst_n) inflight_r <= CREDIT_W'(CREDITS);
  endproperty
  assert property (p_credits);

  property p_queue_room;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count) + 32'(reserved_r) <= 32'(QUEUE_BEATS);
  endproperty
  assert property (p_queue_room);

  property p_beat_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_bs_rsp_valid |-> info_valid && reserved_r != '0;
  endproperty
  assert property (p_beat_expected);

  property p_desc_rsp_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_desc_rsp_valid |-> desc_wait_r;
  endproperty
  assert property (p_desc_rsp_expected);

  property p_bs_req_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_bs_req_valid && !i_bs_req_ready |=> o_bs_req_valid && $stable(
        o_bs_req
    );
  endproperty
  assert property (p_bs_req_hold);

  property p_desc_req_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_desc_req_valid && !i_desc_req_ready |=> o_desc_req_valid && $stable(
        o_desc_req
    );
  endproperty
  assert property (p_desc_req_hold);

  property p_no_page_cross;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_bs_req_valid |-> (13'(o_bs_req.addr[11:0]) + 13'({o_bs_req.len, 5'b0})) < 13'd4096;
  endproperty
  assert property (p_no_page_cross);

  property p_take_bound;
    @(posedge i_clk) disable iff (!i_rst_n) head_valid |-> i_take_bytes <= o_lanes.count;
  endproperty
  assert property (p_take_bound);
`endif

endmodule
