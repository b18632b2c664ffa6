module nv_cabac #(
    parameter int unsigned NUM_STREAMS = 16,
    parameter int unsigned MAX_PIC_WIDTH = 4096,
    parameter int unsigned MAX_PIC_HEIGHT = 2176,
    parameter int unsigned MAX_BIT_DEPTH = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    input nv_pkg::ring_port_t i_dring,
    output nv_pkg::ring_ctl_t o_dring_ctl,
    input nv_pkg::bin_req_t i_ctu_bin_req,
    output nv_pkg::bin_rsp_t o_ctu_bin_rsp,
    input nv_pkg::bin_req_t i_resid_bin_req,
    output nv_pkg::bin_rsp_t o_resid_bin_rsp,
    input logic i_held,
    output logic o_busy,
    output logic [2:0] o_bins
);

  import nv_pkg::*;
  import nv_cabac_pkg::*;

  localparam int unsigned ADV_W = 6;
  localparam int unsigned REGULAR_BITS = 6;
  localparam int unsigned INIT_BITS = 9;
  localparam logic [RANGE_W-1:0] INIT_RANGE = RANGE_W'(510);

  // requester select: at most one is valid
  bin_req_t req;
  logic     sel_ctu;

  assign sel_ctu = i_ctu_bin_req.valid;
  assign req     = sel_ctu ? i_ctu_bin_req : i_resid_bin_req;

  // ring window, bits past avail read as zero
  logic             ring_ok;
  logic [ADV_W-1:0] avail;
  logic [     31:0] bits;
  logic [     31:0] avail_mask;

  assign ring_ok    = i_dring.valid && !i_dring.job_end;
  assign avail      = i_dring.avail > 6'd32 ? 6'd32 : i_dring.avail;
  assign bits       = i_dring.window & avail_mask;

  // each mask bit is one compare of the port's count, which the clamp above cannot change, so the mask starts
  // the bin loop without a shifter
  always_comb begin
    for (int k = 0; k < 32; k++) begin
      avail_mask[31-k] = i_dring.avail > 6'(k);
    end
  end

  // arithmetic engine state
  logic [RANGE_W-1:0] range_r;
  logic [RANGE_W-1:0] range_nxt;
  logic [RANGE_W-1:0] offset_r;
  logic [RANGE_W-1:0] offset_nxt;
  logic               live_r;
  logic               live_nxt;
  logic [        2:0] bins_r;
  logic [        2:0] bins_nxt;
  logic               busy_r;
  logic               live_req_r;
  logic               live_delayed_r;
  logic               held_r;

  // counts of the request
  logic [        2:0] byp_count;
  logic [        4:0] raw_count;

  assign byp_count = req.count == '0 ? 3'd1 : (req.count > 5'd4 ? 3'd4 : 3'(req.count));
  assign raw_count = req.count == '0 ? 5'd1 : (req.count > 5'd16 ? 5'd16 : req.count);

  // context store
  ctx_t ctx_rd;
  ctx_t ctx_upd;
  logic ctx_wr;
  logic set_op;
  logic set_done;

  assign set_op = req.valid && (req.op == BIN_INIT_CTX || req.op == BIN_SAVE_WPP || req.op == BIN_LOAD_WPP ||
                                req.op == BIN_SAVE_DEP || req.op == BIN_LOAD_DEP);

  nv_cabac_ctx u_ctx (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_idx(req.ctx),
      .o_rd_ctx(ctx_rd),
      .i_wr_en(ctx_wr),
      .i_wr_ctx(ctx_upd),
      .i_op_valid(set_op),
      .i_op(req.op),
      .i_slice_qp(req.slice_qp),
      .i_init_type(req.init_type),
      .o_done(set_done)
  );

  // regular, bypass and terminate engines
  logic [        3:0] eng_value;
  logic [        2:0] eng_count;
  logic [RANGE_W-1:0] eng_range;
  logic [RANGE_W-1:0] eng_offset;
  logic [        2:0] eng_need;
  logic               eng_terminated;

  nv_cabac_engine u_engine (
      .i_op(req.op),
      .i_count(byp_count),
      .i_range(range_r),
      .i_offset(offset_r),
      .i_ctx(ctx_rd),
      .i_bits(bits),
      .o_value(eng_value),
      .o_count(eng_count),
      .o_range(eng_range),
      .o_offset(eng_offset),
      .o_ctx(ctx_upd),
      .o_need(eng_need),
      .o_terminated(eng_terminated)
  );

  // alignment and raw reads
  logic [ 2:0] align_bits;
  logic [ 7:0] align_mask;
  logic        align_nonzero;
  logic [15:0] raw_value;
  logic [ 8:0] init_offset;

  assign align_bits    = 3'(4'd8 - {1'b0, i_dring.bit_pos[2:0]});
  assign align_mask    = ~(8'hff >> align_bits);
  assign align_nonzero = |(bits[31:24] & align_mask);
  assign raw_value     = 16'(bits[31:16] >> (5'd16 - raw_count));
  assign init_offset   = bits[31:23];

  // request decode: bits wanted, completion, advance and result
  logic             ack;
  logic             error;
  logic [ADV_W-1:0] want;
  logic [ADV_W-1:0] need;
  logic [ADV_W-1:0] adv;
  logic             have;
  logic [     15:0] value;
  logic [      4:0] count;
  logic             done;

  always_comb begin
    unique case (req.op)
      BIN_REGULAR:                  want = ADV_W'(REGULAR_BITS);
      BIN_BYPASS, BIN_BYPASS_UNARY: want = ADV_W'(byp_count);
      BIN_TERMINATE:                want = ADV_W'(1);
      BIN_RAW:                      want = ADV_W'(raw_count);
      BIN_ALIGN:                    want = ADV_W'(align_bits);
      BIN_INIT_ENGINE:              want = ADV_W'(INIT_BITS);
      default:                      want = '0;
    endcase
  end

  // want is at most 16, so the unclamped count decides as the clamped one would
  assign have = ring_ok && (i_dring.avail >= want || i_dring.nal_end);

  always_comb begin
    ack        = 1'b0;
    error      = 1'b0;
    need       = '0;
    value      = '0;
    count      = 5'd1;
    done       = 1'b0;
    ctx_wr     = 1'b0;
    range_nxt  = range_r;
    offset_nxt = offset_r;
    live_nxt   = live_r;
    bins_nxt   = '0;

    if (req.valid) begin
      unique case (req.op)
        BIN_REGULAR, BIN_BYPASS, BIN_BYPASS_UNARY, BIN_TERMINATE: begin
          ack    = have;
          need   = ADV_W'(eng_need);
          value  = 16'(eng_value);
          count  = 5'(eng_count);
          error  = need > avail;
          ctx_wr = have && req.op == BIN_REGULAR && i_rst_n;
          if (have) begin
            range_nxt  = eng_range;
            offset_nxt = eng_offset;
            live_nxt   = !eng_terminated;
            bins_nxt   = eng_count;
          end
        end
        BIN_RAW: begin
          ack   = have;
          need  = ADV_W'(raw_count);
          value = raw_value;
          count = raw_count;
          error = need > avail;
        end
        BIN_ALIGN: begin
          ack   = have;
          need  = ADV_W'(align_bits);
          error = align_nonzero || need > avail;
          value = 16'(need > avail ? ERR_TRUNCATED : ERR_SYNTAX_RANGE);
        end
        BIN_INIT_ENGINE: begin
          ack   = have;
          need  = ADV_W'(INIT_BITS);
          error = init_offset >= 9'd510 || need > avail;
          value = 16'(need > avail ? ERR_TRUNCATED : ERR_CABAC_OFFSET);
          // an offset of 510 or 511 leaves the engine unusable until the next initialization
          if (have) begin
            range_nxt  = INIT_RANGE;
            offset_nxt = init_offset;
            live_nxt   = !error;
          end
        end
        BIN_FINISH: begin
          // the rest of the NAL unit may hold only alignment zeros and cabac_zero_words
          value = 16'(ERR_RBSP_LEFTOVER);
          if (ring_ok) begin
            if (|bits) begin
              ack   = 1'b1;
              error = 1'b1;
              done  = 1'b1;
            end else if (i_dring.nal_end) begin
              ack  = 1'b1;
              done = 1'b1;
            end else begin
              need = avail;
            end
          end
          if (ack) begin
            live_nxt = 1'b0;
          end
        end
        default: begin
          ack = set_done;
        end
      endcase
    end
  end

  // never advance past the window
  assign adv = need > avail ? avail : need;

  // read position after the request: a carry-select on the bytes the advance crosses
  logic [28:0] byte_base;
  logic [31:0] escaped_base;
  logic [5:0] pos_low;
  logic [2:0] byte_step;
  logic [28:0] byte_cand[8];
  logic [31:0] escaped_cand[8];

  assign byte_base    = i_dring.bit_pos[31:3];
  assign escaped_base = {3'b000, byte_base} + i_dring.removed;
  assign pos_low      = {3'b000, i_dring.bit_pos[2:0]} + (ring_ok ? adv : '0);
  assign byte_step    = pos_low[5:3];

  always_comb begin
    // an advance of at most 32 bits crosses at most four byte boundaries
    for (int k = 0; k < 8; k++) begin
      byte_cand[k]    = k < 5 ? byte_base + 29'(k) : byte_base;
      escaped_cand[k] = k < 5 ? escaped_base + 32'(k) : escaped_base;
    end
  end

  // responses
  bin_rsp_t rsp;

  // nothing completes while the unit is in reset
  logic ack_out;
  assign ack_out = ack && i_rst_n;

  always_comb begin
    rsp.ack             = ack_out;
    rsp.value           = value;
    rsp.count           = count;
    rsp.error           = ack_out && error;
    rsp.bit_pos         = {byte_cand[byte_step], pos_low[2:0]};
    rsp.escaped_pos     = escaped_cand[byte_step];
    rsp.nal_offset      = i_dring.nal_offset;

    o_ctu_bin_rsp       = rsp;
    o_ctu_bin_rsp.ack   = ack_out && sel_ctu;
    o_resid_bin_rsp     = rsp;
    o_resid_bin_rsp.ack = ack_out && !sel_ctu;
  end

  // ring control
  always_comb begin
    o_dring_ctl.advance  = i_rst_n && ring_ok && (ack || (req.valid && req.op == BIN_FINISH)) ? adv : '0;
    o_dring_ctl.handover = 1'b0;
    o_dring_ctl.done = i_rst_n && done;
  end

  // state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      bins_r <= '0;
      busy_r <= 1'b0;
      live_req_r <= 1'b0;
      live_delayed_r <= 1'b0;
    end else begin
      live_r <= live_nxt;
      bins_r <= bins_nxt;
      // a cycle without a request in which a requester waits on a full output stream is not busy
      live_req_r <= live_r && req.valid;
      live_delayed_r <= live_r;
      busy_r <= live_req_r || (live_delayed_r && !held_r);
    end
  end

  // range and offset are datapath: BIN_INIT_ENGINE sets them before the first bin
  always_ff @(posedge i_clk) begin
    range_r  <= range_nxt;
    offset_r <= offset_nxt;
    // no reset and no gate in front: i_held arrives late from the requesters' output streams
    held_r   <= i_held;
  end

  assign o_busy = busy_r && i_rst_n;
  assign o_bins = i_rst_n ? bins_r : '0;

`ifndef SYNTHESIS
  // iterative renormalization of 9.3.4.3.3, the reference for the single-step one
  function automatic logic [2*RANGE_W-1:0] renorm_loop(input logic [RANGE_W-1:0] range_in,
                                                       input logic [RANGE_W-1:0] offset_in,
                                                       input logic [31:0] window);
    logic [RANGE_W-1:0] r;
    logic [RANGE_W-1:0] o;
    int                 k;
    r = range_in;
    o = offset_in;
    k = 0;
    while (r < 256 && k < 8) begin
      r = {r[RANGE_W-2:0], 1'b0};
      o = {o[RANGE_W-2:0], window[31-k]};
      k++;
    end
    return {r, o};
  endfunction

  function automatic logic [2*RANGE_W-1:0] regular_loop(
      input logic [RANGE_W-1:0] range_in, input logic [RANGE_W-1:0] offset_in,
      input logic [STATE_W-1:0] state, input logic [31:0] window);
    logic [        7:0] lps;
    logic [RANGE_W-1:0] r;
    logic [RANGE_W-1:0] o;
    lps = RANGE_LPS[state][range_in[7:6]];
    r   = range_in - RANGE_W'(lps);
    o   = offset_in;
    if (o >= r) begin
      o = o - r;
      r = RANGE_W'(lps);
    end
    return renorm_loop(r, o, window);
  endfunction

  property p_one_requester;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_ctu_bin_req.valid && i_resid_bin_req.valid);
  endproperty
  assert property (p_one_requester);

  property p_renorm_single_step;
    @(posedge i_clk) disable iff (!i_rst_n)
      (req.valid && req.op == BIN_REGULAR && ack) |->
        {range_nxt, offset_nxt} == regular_loop(
        range_r, offset_r, ctx_rd.state, bits
    );
  endproperty
  assert property (p_renorm_single_step);

  property p_regular_state_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      (req.valid && req.op == BIN_REGULAR) |-> ctx_rd.state <= STATE_W'(62);
  endproperty
  assert property (p_regular_state_range);

  property p_engine_invariant;
    @(posedge i_clk) disable iff (!i_rst_n)
      live_r |-> (range_r >= 9'd256 && range_r <= 9'd510 && offset_r < range_r);
  endproperty
  assert property (p_engine_invariant);

  property p_bins_need_live_engine;
    @(posedge i_clk) disable iff (!i_rst_n)
      (req.valid && (req.op == BIN_REGULAR || req.op == BIN_BYPASS || req.op == BIN_BYPASS_UNARY ||
                     req.op == BIN_TERMINATE)) |-> live_r;
  endproperty
  assert property (p_bins_need_live_engine);

  // the data port keeps one NAL unit until nv_cabac gives it back
  property p_nal_unit_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_dring.valid && !o_dring_ctl.done) |=>
        (!i_dring.valid || $stable(
        {i_dring.job, i_dring.nal_offset, i_dring.nal_type, i_dring.temporal_id_plus1}
    ));
  endproperty
  assert property (p_nal_unit_held);

  property p_advance_within_window;
    @(posedge i_clk) disable iff (!i_rst_n) o_dring_ctl.advance <= i_dring.avail;
  endproperty
  assert property (p_advance_within_window);

  property p_ctu_request_held;
    @(posedge i_clk) disable iff (!i_rst_n) (i_ctu_bin_req.valid && !o_ctu_bin_rsp.ack) |=> $stable(
        i_ctu_bin_req
    );
  endproperty
  assert property (p_ctu_request_held);

  property p_resid_request_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_resid_bin_req.valid && !o_resid_bin_rsp.ack) |=> $stable(
        i_resid_bin_req
    );
  endproperty
  assert property (p_resid_request_held);

  // idle cycles where the bin interface changes hands, printed at the end of the simulation. A switch that
  // idles longer than +handoff_idle_max cycles fails.
  int unsigned       handoff_count[2];
  int unsigned       handoff_idle [2];
  int unsigned       idle_run;
  int unsigned       idle_total;
  int                idle_max;
  logic        [1:0] last_owner;

  initial begin
    handoff_count = '{0, 0};
    handoff_idle = '{0, 0};
    idle_run = 0;
    idle_total = 0;
    last_owner = 2'd0;
    if (!$value$plusargs("handoff_idle_max=%d", idle_max)) begin
      idle_max = -1;
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_owner <= 2'd0;
      idle_run   <= 0;
    end else if (req.valid) begin
      if (last_owner != 2'd0 && last_owner != (sel_ctu ? 2'd1 : 2'd2)) begin
        handoff_count[sel_ctu] <= handoff_count[sel_ctu] + 1;
        handoff_idle[sel_ctu]  <= handoff_idle[sel_ctu] + idle_run;
        assert (idle_max < 0 || int'(idle_run) <= idle_max)
        else
          $error(
              "nv_cabac: %0d idle cycles before the %s takes the bin interface",
              idle_run,
              sel_ctu ? "nv_ctu" : "nv_resid"
          );
      end
      idle_run <= 0;
      if (ack) begin
        last_owner <= sel_ctu ? 2'd1 : 2'd2;
      end
    end else if (live_r && !i_held) begin
      idle_run   <= idle_run + 1;
      idle_total <= idle_total + 1;
    end else if (!live_r) begin
      last_owner <= 2'd0;
      idle_run   <= 0;
    end
  end

  final begin
    if (handoff_count[0] + handoff_count[1] != 0) begin
      $display(
          "nv_cabac hand-off: nv_ctu to nv_resid %0d times, %0d idle cycles; nv_resid to nv_ctu %0d times, %0d idle cycles; %0d idle cycles in all",
          handoff_count[0], handoff_idle[0], handoff_count[1], handoff_idle[1], idle_total);
    end
  end

  // the compare-built mask and the count used for completion agree with the clamped count
  property p_avail_mask;
    @(posedge i_clk) disable iff (!i_rst_n)
      avail_mask == (avail >= 6'd32 ? '1 : ~(32'hffff_ffff >> avail)) && want <= 6'd16;
  endproperty
  assert property (p_avail_mask);

  property p_ctx_index_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      (req.valid && req.op == BIN_REGULAR) |-> int'(req.ctx) < nv_pkg::NUM_CTX;
  endproperty
  assert property (p_ctx_index_range);
`endif

endmodule
