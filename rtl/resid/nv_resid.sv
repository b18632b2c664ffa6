module nv_resid #(
  parameter int unsigned NUM_STREAMS = 16,
  parameter int unsigned MAX_PIC_WIDTH = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176,
  parameter int unsigned MAX_BIT_DEPTH = 10
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_tu_cmd_valid,
  output logic o_tu_cmd_ready,
  input  nv_pkg::tu_rec_t i_tu_cmd,
  input  logic i_first_valid = 1'b0,
  input  nv_pkg::bin_req_t i_first_req = '0,
  output logic o_busy,
  output logic o_held,
  output nv_pkg::bin_req_t o_bin_req,
  input  nv_pkg::bin_rsp_t i_bin_rsp,
  output logic o_tu_valid,
  input  logic i_tu_ready,
  output nv_pkg::tu_rec_t o_tu,
  input  logic i_killed = 1'b0,
  output logic o_err_valid,
  output nv_pkg::err_event_t o_err
);

  import nv_pkg::*;
  import nv_resid_pkg::*;

  // a transform unit sends up to three headers that need bins before nv_ctu waits on busy
  localparam int unsigned IN_DEPTH   = 4;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned PENDING_W  = $clog2(IN_DEPTH + 2);
  localparam int unsigned ENTRY_W    = $bits(tu_rec_t) + 2 + GROUP_IDX_W + 1;

  // input queue
  logic    in_valid;
  logic    in_pop;
  tu_rec_t in_rec;
  logic [$clog2(IN_DEPTH+1)-1:0] in_count;

  logic in_ready;
  logic direct;

  // the queue takes nothing while in reset
  assign o_tu_cmd_ready = in_ready && i_rst_n;

  nv_fifo #(
    .WIDTH($bits(tu_rec_t)),
    .DEPTH(IN_DEPTH)
  ) u_in (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(i_tu_cmd_valid && i_rst_n && !direct),
    .o_push_ready(in_ready),
    .i_push_data(i_tu_cmd),
    .o_pop_valid(in_valid),
    .i_pop_ready(in_pop),
    .o_pop_data(in_rec),
    .o_count(in_count)
  );

  // the command of a TU header sits above its transform_skip and num_groups fields
  localparam int unsigned CMD_MSB = $bits(tu_header_t) - 1;

  localparam int unsigned CMD_LSB = CMD_MSB + 1 - $bits(tu_cmd_t);

  function automatic int cmd_field_lsb(input int which);
    tu_cmd_t c;
    c = '0;
    if (which == 0) begin
      c.cbf = 1'b1;
    end else begin
      c.pcm = 1'b1;
    end
    for (int i = 0; i < $bits(tu_cmd_t); i++) begin
      if (c[i]) begin
        return i;
      end
    end
    return 0;
  endfunction

  localparam int unsigned CBF_BIT = CMD_LSB + cmd_field_lsb(0);
  localparam int unsigned PCM_BIT = CMD_LSB + cmd_field_lsb(1);

  // headers that need bins: cbf set or PCM samples
  logic push_needs_bins;
  logic head_needs_bins;

  assign push_needs_bins = i_tu_cmd.kind == K_DATA && i_tu_cmd.beat_kind == TU_HEADER &&
                           (i_tu_cmd.payload[CBF_BIT] || i_tu_cmd.payload[PCM_BIT]);

  // fields of the CTU start record that an error event carries
  function automatic int ctu_field_lsb(input int which);
    ctu_info_t c;
    c = '0;
    unique case (which)
      0: c.job = 4'd1;
      1: c.addr_rs = 16'd1;
      default: c.slice_addr_rs = 16'd1;
    endcase
    for (int i = 0; i < $bits(ctu_info_t); i++) begin
      if (c[i]) begin
        return i;
      end
    end
    return 0;
  endfunction

  localparam int unsigned CTU_JOB_LSB   = ctu_field_lsb(0);
  localparam int unsigned CTU_ADDR_LSB  = ctu_field_lsb(1);
  localparam int unsigned CTU_SLICE_LSB = ctu_field_lsb(2);

  tu_cmd_t                in_cmd;
  tu_cmd_t                push_cmd;
  tu_cmd_t                start_cmd;
  logic [PARAM_IDX_W-1:0] in_beat_index;
  logic [PARAM_W-1:0]     in_beat_word;

  assign in_cmd        = tu_cmd_t'(in_rec.payload[CMD_MSB -: $bits(tu_cmd_t)]);
  assign push_cmd      = tu_cmd_t'(i_tu_cmd.payload[CMD_MSB -: $bits(tu_cmd_t)]);
  assign in_beat_index = in_rec.payload[PARAM_W +: PARAM_IDX_W];
  assign in_beat_word  = in_rec.payload[PARAM_W-1:0];

  // busy: headers accepted whose bins are not all decoded
  logic [PENDING_W-1:0] pending_r;
  logic [PENDING_W-1:0] pending_nxt;
  logic                 accept_bins;
  logic                 bins_done;

  assign accept_bins = i_tu_cmd_valid && o_tu_cmd_ready && push_needs_bins;

  always_comb begin
    pending_nxt = pending_r;
    if (accept_bins && !bins_done) begin
      pending_nxt = pending_r + 1'b1;
    end else if (!accept_bins && bins_done) begin
      pending_nxt = pending_r - 1'b1;
    end
  end

  // banks of the group store
  logic [NUM_BANKS-1:0] bank_busy_r;
  logic [NUM_BANKS-1:0] bank_busy_nxt;
  logic                 bank_sel_r;
  logic                 bank_sel_nxt;
  logic                 bank_free;
  logic                 bank_free_id;

  // parameters and position; the whole picture record is kept, this unit reads some of its fields
  /* verilator lint_off UNUSEDSIGNAL */
  pic_param_t           pic;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 pic_wr;
  logic                 ts_enabled_r;
  logic                 sdh_enabled_r;
  logic [3:0]           pcm_luma_r;
  logic [3:0]           pcm_chroma_r;
  job_t                 job_r;
  ctb_addr_t            ctb_addr_r;
  ctb_addr_t            slice_addr_r;

  assign pic_wr = in_pop && in_rec.kind == K_PIC;

  nv_param_shadow #(
    .RECORD_W($bits(pic_param_t))
  ) u_pic (
    .i_clk(i_clk),
    .i_wr(pic_wr),
    .i_index(in_beat_index),
    .i_word(in_beat_word),
    .o_record(pic)
  );

  assign ts_enabled_r  = pic.transform_skip_enabled;
  assign sdh_enabled_r = pic.sign_data_hiding;
  assign pcm_luma_r    = pic.pcm_bit_depth_luma;
  assign pcm_chroma_r  = pic.pcm_bit_depth_chroma;

  logic arm;
  logic armed_r;

  // parse of coded blocks, and PCM samples
  bin_req_t             parse_bin_req;
  logic                 parse_start;
  logic                 parse_idle;
  logic                 block_idle;
  logic                 block_done;
  logic                 block_ending;
  logic                 block_bins_done;
  logic                 group_we;
  logic [GROUP_IDX_W:0] group_addr;
  group_t               group;
  logic                 parse_rec_valid;
  tu_rec_t              parse_rec;
  logic [GROUP_IDX_W:0] parse_rec_groups;
  logic                 parse_rec_bank;
  logic                 queue_space;
  logic                 parse_err_valid;
  logic [7:0]           parse_err_detail;
  err_class_e           parse_err_class;
  logic [BITPOS_W-1:0]  parse_err_bit_pos;

  nv_resid_parse u_parse (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(parse_start && !start_cmd.pcm),
    .i_cmd(start_cmd),
    .i_bank(bank_sel_r),
    .i_arm(arm),
    .i_arm_req(i_first_req),
    .o_idle(block_idle),
    .o_bins_done(block_bins_done),
    .o_done(block_done),
    .o_ending(block_ending),
    .i_ts_enabled(ts_enabled_r),
    .i_sdh_enabled(sdh_enabled_r),
    .o_bin_req(parse_bin_req),
    .i_bin_ack(i_bin_rsp.ack),
    .i_bin_value(i_bin_rsp.value[3:0]),
    .i_bin_count(i_bin_rsp.count),
    .i_bin_error(i_bin_rsp.error),
    .i_bin_bit_pos(i_bin_rsp.bit_pos),
    .o_group_we(group_we),
    .o_group_addr(group_addr),
    .o_group(group),
    .i_space(queue_space),
    .o_rec_valid(parse_rec_valid),
    .o_rec(parse_rec),
    .o_rec_groups(parse_rec_groups),
    .o_rec_bank(parse_rec_bank),
    .o_err_valid(parse_err_valid),
    .o_err_class(parse_err_class),
    .o_err_detail(parse_err_detail),
    .o_err_bit_pos(parse_err_bit_pos)
  );

  bin_req_t            pcm_bin_req;
  logic                pcm_idle;
  logic                pcm_done;
  logic                pcm_rec_valid;
  tu_rec_t             pcm_rec;
  logic                pcm_err_valid;
  logic [BITPOS_W-1:0] pcm_err_bit_pos;

  nv_resid_pcm u_pcm (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(parse_start && start_cmd.pcm),
    .i_cmd(start_cmd),
    .o_idle(pcm_idle),
    .o_done(pcm_done),
    .i_pcm_depth_luma(pcm_luma_r),
    .i_pcm_depth_chroma(pcm_chroma_r),
    .o_bin_req(pcm_bin_req),
    .i_bin_ack(i_bin_rsp.ack),
    .i_bin_value(i_bin_rsp.value[SAMPLE_W-1:0]),
    .i_bin_error(i_bin_rsp.error),
    .i_bin_bit_pos(i_bin_rsp.bit_pos),
    .i_space(queue_space),
    .o_rec_valid(pcm_rec_valid),
    .o_rec(pcm_rec),
    .o_err_valid(pcm_err_valid),
    .o_err_bit_pos(pcm_err_bit_pos)
  );

  // one of the two runs at a time, so their requests never meet
  assign parse_idle = block_idle && pcm_idle;

  // a coded block starts in the cycle the block before it pushes its header
  logic startable;

  assign startable = parse_idle || (block_ending && pcm_idle);

  // a header pushed by nv_ctu into its empty output arrives in the next cycle, so an idle parse with a free bank
  // takes the block's first request now and presents it then
  assign arm = i_first_valid && i_rst_n && !armed_r && !i_tu_cmd_valid && !in_valid && startable &&
               !bank_busy_r[bank_sel_r];
  assign bins_done  = block_bins_done || pcm_done;

  always_comb begin
    o_bin_req       = pcm_idle ? parse_bin_req : pcm_bin_req;
    o_bin_req.valid = (parse_bin_req.valid || pcm_bin_req.valid) && i_rst_n;
  end

  // ordered record queue between parse and output
  logic               queue_ready;
  logic               queue_push;
  logic [ENTRY_W-1:0] queue_in;
  logic               queue_valid;
  logic               queue_pop;
  logic [ENTRY_W-1:0] queue_out;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  logic               pass_push;

  assign queue_space     = queue_count != ($clog2(QUEUE_DEPTH+1))'(QUEUE_DEPTH);
  assign head_needs_bins = in_rec.kind == K_DATA && in_rec.beat_kind == TU_HEADER && (in_cmd.cbf || in_cmd.pcm);

  // a header that needs bins starts straight from the input when the queue is empty, a cycle earlier
  assign direct    = i_tu_cmd_valid && o_tu_cmd_ready && push_needs_bins && !in_valid &&
                     (push_cmd.pcm ? parse_idle : startable && !bank_busy_r[bank_sel_r]);
  assign start_cmd = direct ? push_cmd : in_cmd;

  // the head is forwarded, or starts a parse once a bank is free
  always_comb begin
    parse_start = direct;
    pass_push   = 1'b0;
    in_pop      = 1'b0;
    if (in_valid && head_needs_bins) begin
      if (in_cmd.pcm ? parse_idle : startable && !bank_busy_r[bank_sel_r]) begin
        parse_start = 1'b1;
        in_pop      = 1'b1;
      end
    end else if (parse_idle && in_valid && queue_space) begin
      pass_push = 1'b1;
      in_pop    = 1'b1;
    end
  end

  always_comb begin
    queue_push = pass_push || parse_rec_valid || pcm_rec_valid;
    if (parse_rec_valid) begin
      queue_in = {1'b1, parse_rec_bank, parse_rec_groups, parse_rec};
    end else if (pcm_rec_valid) begin
      queue_in = {1'b0, 1'b0, (GROUP_IDX_W+1)'(0), pcm_rec};
    end else begin
      queue_in = {1'b0, 1'b0, (GROUP_IDX_W+1)'(0), in_rec};
    end
  end

  nv_fifo #(
    .WIDTH(ENTRY_W),
    .DEPTH(QUEUE_DEPTH)
  ) u_queue (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(queue_push),
    .o_push_ready(queue_ready),
    .i_push_data(queue_in),
    .o_pop_valid(queue_valid),
    .i_pop_ready(queue_pop),
    .o_pop_data(queue_out),
    .o_count(queue_count)
  );

  logic out_valid;

  assign o_tu_valid = out_valid && i_rst_n;

  nv_resid_out #(
    .OUT_DEPTH(4)
  ) u_out (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_rec_valid(queue_valid),
    .o_rec_ready(queue_pop),
    .i_rec(queue_out[$bits(tu_rec_t)-1:0]),
    .i_rec_uses_bank(queue_out[ENTRY_W-1]),
    .i_rec_bank(queue_out[ENTRY_W-2]),
    .i_rec_groups(queue_out[$bits(tu_rec_t) +: GROUP_IDX_W+1]),
    .i_group_we(group_we),
    .i_group_addr(group_addr),
    .i_group(group),
    .o_bank_free(bank_free),
    .o_bank_free_id(bank_free_id),
    .o_tu_valid(out_valid),
    .i_tu_ready(i_tu_ready && i_rst_n),
    .o_tu(o_tu)
  );

  // bank ownership: taken when a parse starts, given back when its groups have left
  always_comb begin
    bank_busy_nxt = bank_busy_r;
    bank_sel_nxt  = bank_sel_r;
    if (bank_free) begin
      bank_busy_nxt[bank_free_id] = 1'b0;
    end
    if (parse_start && !start_cmd.pcm) begin
      bank_busy_nxt[bank_sel_r] = 1'b1;
      bank_sel_nxt = !bank_sel_r;
    end
  end

  // error event. nv_ctu aborts the slice on the first one, so the blocks it had already queued behind the failing
  // block report nothing until the K_ABORT or the next K_CTU record leaves the input queue.
  err_event_t err_r;
  logic       err_valid_r;
  logic       err_mute_r;
  logic       err_now;

  assign err_now = (parse_err_valid || pcm_err_valid) && !err_mute_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r    <= '0;
      armed_r      <= 1'b0;
      bank_busy_r  <= '0;
      bank_sel_r   <= 1'b0;
      err_valid_r  <= 1'b0;
      err_mute_r   <= 1'b0;
    end else begin
      pending_r    <= pending_nxt;
      armed_r      <= arm;
      bank_busy_r  <= bank_busy_nxt;
      bank_sel_r   <= bank_sel_nxt;
      // the data of a killed job ends wherever its fetch stood, so a fault found in it is not recorded
      err_valid_r  <= err_now && !i_killed;
      if (parse_err_valid || pcm_err_valid) begin
        err_mute_r <= 1'b1;
      end else if (in_pop && in_rec.kind inside {K_ABORT, K_CTU}) begin
        err_mute_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_pop && in_rec.kind == K_CTU) begin
      job_r        <= in_rec.payload[CTU_JOB_LSB +: JOB_W];
      ctb_addr_r   <= in_rec.payload[CTU_ADDR_LSB +: CTB_ADDR_W];
      slice_addr_r <= in_rec.payload[CTU_SLICE_LSB +: CTB_ADDR_W];
    end
    if (err_now) begin
      err_r.err_class  <= parse_err_valid ? parse_err_class : ERR_TRUNCATED;
      err_r.detail     <= parse_err_valid ? parse_err_detail : '0;
      err_r.job        <= job_r;
      err_r.slice_addr <= slice_addr_r;
      err_r.ctb_addr   <= ctb_addr_r;
      err_r.nal_offset <= i_bin_rsp.nal_offset;
      err_r.bit_offset <= parse_err_valid ? parse_err_bit_pos : pcm_err_bit_pos;
    end
  end

  // every valid and ready output is low while reset is asserted
  // busy comes from the count alone and falls at the edge after the last bin, so that the last bin's decision
  // stays out of nv_ctu's request path
  assign o_busy      = pending_r != '0 && i_rst_n;
  assign o_held      = !parse_idle && !queue_space && i_rst_n;
  assign o_err_valid = err_valid_r && i_rst_n;
  assign o_err       = err_r;

`ifndef SYNTHESIS
  // idle cycles between a block's last bin and the first request of a block already waiting behind it, printed
  // at the end of the simulation
  int unsigned chain_count;
  int unsigned chain_idle;
  logic        chain_open;

  initial begin
    chain_count = 0;
    chain_idle = 0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_open <= 1'b0;
    end else if (chain_open) begin
      if (o_bin_req.valid) begin
        chain_open <= 1'b0;
        chain_count <= chain_count + 1;
      end else begin
        chain_idle <= chain_idle + 1;
      end
    end else if (bins_done && (head_needs_bins && in_valid || push_needs_bins && i_tu_cmd_valid)) begin
      chain_open <= 1'b1;
    end
  end

  final begin
    if (chain_count != 0) begin
      $display("nv_resid: %0d blocks started behind another block, %0d idle cycles", chain_count, chain_idle);
    end
  end

  // the header of an armed block is at the input and starts directly
  property p_armed_direct;
    @(posedge i_clk) disable iff (!i_rst_n) armed_r |-> (direct && !push_cmd.pcm);
  endproperty
  assert property (p_armed_direct);

  property p_queue_push_accepted;
    @(posedge i_clk) disable iff (!i_rst_n) queue_push |-> (queue_space && queue_ready);
  endproperty
  assert property (p_queue_push_accepted);

  property p_single_queue_source;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0({pass_push, parse_rec_valid, pcm_rec_valid});
  endproperty
  assert property (p_single_queue_source);

  property p_input_bound;
    @(posedge i_clk) disable iff (!i_rst_n) int'(in_count) <= IN_DEPTH;
  endproperty
  assert property (p_input_bound);

  property p_pending_bound;
    @(posedge i_clk) disable iff (!i_rst_n) int'(pending_r) <= IN_DEPTH + 1;
  endproperty
  assert property (p_pending_bound);

  // a direct start never overtakes a queued record
  property p_direct_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) direct |-> (!in_valid && !in_pop && startable);
  endproperty
  assert property (p_direct_in_order);

  property p_one_block_source;
    @(posedge i_clk) disable iff (!i_rst_n) !(parse_bin_req.valid && pcm_bin_req.valid) && !(block_done && pcm_done);
  endproperty
  assert property (p_one_block_source);

  property p_bank_free_owned;
    @(posedge i_clk) disable iff (!i_rst_n) bank_free |-> bank_busy_r[bank_free_id];
  endproperty
  assert property (p_bank_free_owned);

  // bins and raw reads come back right-aligned in count bits
  property p_value_width;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_bin_rsp.ack && o_bin_req.op inside {BIN_REGULAR, BIN_BYPASS, BIN_BYPASS_UNARY, BIN_RAW}) |->
        (32'(i_bin_rsp.value) >> i_bin_rsp.count) == 0;
  endproperty
  assert property (p_value_width);

  // the escaped position never trails the RBSP byte position
  property p_escaped_position;
    @(posedge i_clk) disable iff (!i_rst_n) i_bin_rsp.ack |-> i_bin_rsp.escaped_pos >= (i_bin_rsp.bit_pos >> 3);
  endproperty
  assert property (p_escaped_position);

  property p_input_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_tu_cmd_valid && !o_tu_cmd_ready) |=> (i_tu_cmd_valid && $stable(i_tu_cmd));
  endproperty
  assert property (p_input_held);
`endif

endmodule
