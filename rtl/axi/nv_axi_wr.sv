module nv_axi_wr #(
    parameter int unsigned PORTS = 3,
    parameter int unsigned BUFFER_DEPTH = 32,
    parameter int unsigned MAX_OUTSTANDING = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [PORTS-1:0] i_req_valid,
    output logic [PORTS-1:0] o_req_ready,
    input nv_axi_pkg::mem_wr_req_t [PORTS-1:0] i_req,
    input logic [PORTS-1:0] i_data_valid,
    output logic [PORTS-1:0] o_data_ready,
    input nv_axi_pkg::mem_wr_data_t [PORTS-1:0] i_data,
    output logic [PORTS-1:0] o_rsp_valid,
    output nv_axi_pkg::mem_wr_rsp_t [PORTS-1:0] o_rsp,
    input logic i_bounds_valid,
    input nv_axi_pkg::job_bounds_t i_bounds,
    input nv_pkg::job_t i_bounds_job,
    output logic o_m_axi_awvalid,
    input logic i_m_axi_awready,
    output nv_axi_pkg::axi_ax_t o_m_axi_aw,
    output logic o_m_axi_wvalid,
    input logic i_m_axi_wready,
    output nv_axi_pkg::axi_w_t o_m_axi_w,
    input logic i_m_axi_bvalid,
    output logic o_m_axi_bready,
    input nv_axi_pkg::axi_b_t i_m_axi_b,
    output logic o_drop_err_valid,
    output nv_pkg::err_event_t o_drop_err,
    output logic o_b_err_valid,
    output nv_pkg::err_event_t o_b_err
);
  import nv_pkg::*;
  import nv_axi_pkg::*;

  // requester ports
  localparam int unsigned WR_PORT_PIC = 0;
  localparam int unsigned WR_PORT_MFW = 1;
  localparam int unsigned WR_PORT_PSW = 2;
  localparam logic [2:0] PORT_CODE_BASE = 3'd5;

  localparam logic [2:0] AXI_SIZE_BEAT = 3'($clog2(BEAT_BYTES));
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_DEFAULT = 4'b0011;
  localparam logic [2:0] AXI_PROT_DEFAULT = 3'b000;
  localparam logic [1:0] BUS_KIND_WRITE = 2'd1;
  localparam logic [1:0] BUS_KIND_DROPPED = 2'd2;
  localparam int unsigned PORT_W = $clog2(PORTS);

  function automatic axi_id_t port_id(input logic [PORT_W-1:0] port);
    axi_id_t id;
    case (port)
      PORT_W'(WR_PORT_PIC): id = WID_PICTURE;
      PORT_W'(WR_PORT_MFW): id = WID_MOTION;
      PORT_W'(WR_PORT_PSW): id = WID_PARAM;
      default:              id = WID_PARAM;
    endcase
    return id;
  endfunction

  typedef struct packed {
    logic [PORT_W-1:0] port;
    mem_wr_req_t       req;
  } burst_t;

  // port buffers
  axi_b_t b_r;
  logic [PORTS-1:0] burst_valid;
  mem_wr_req_t [PORTS-1:0] burst;
  logic [PORTS-1:0] burst_grant;
  logic [PORTS-1:0] beat_read;
  mem_wr_data_t [PORTS-1:0] beat;
  logic [PORTS-1:0] sent_valid;
  logic sent_dropped;
  logic [PORTS-1:0] b_valid;
  logic [PORTS-1:0] port_b_err_valid;
  job_t [PORTS-1:0] port_b_err_job;
  logic [1:0] port_b_err_resp[PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    nv_axi_wport #(
        .DEPTH(BUFFER_DEPTH),
        .MAX_OUTSTANDING(MAX_OUTSTANDING)
    ) u_port (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_req_valid(i_req_valid[p]),
        .o_req_ready(o_req_ready[p]),
        .i_req(i_req[p]),
        .i_data_valid(i_data_valid[p]),
        .o_data_ready(o_data_ready[p]),
        .i_data(i_data[p]),
        .o_burst_valid(burst_valid[p]),
        .o_burst(burst[p]),
        .i_burst_grant(burst_grant[p]),
        .i_beat_read(beat_read[p]),
        .o_beat(beat[p]),
        .i_sent_valid(sent_valid[p]),
        .i_sent_dropped(sent_dropped),
        .i_b_valid(b_valid[p]),
        .i_b_resp(b_r.resp),
        .o_rsp_valid(o_rsp_valid[p]),
        .o_rsp(o_rsp[p]),
        .o_b_err_valid(port_b_err_valid[p]),
        .o_b_err_job(port_b_err_job[p]),
        .o_b_err_resp(port_b_err_resp[p])
    );
  end

  // arbitration: a burst is granted once all of its beats are buffered
  logic aw_ready;
  logic queue_ready;
  logic grant_valid;
  logic [PORT_W-1:0] grant_port;
  logic [PORT_W-1:0] last_grant_r;

  always_comb begin
    burst_grant = '0;
    grant_valid = 1'b0;
    grant_port  = last_grant_r;
    // ports after the last grant first, then the others
    for (int pass = 0; pass < 2; pass++) begin
      for (int p = 0; p < PORTS; p++) begin
        if (!grant_valid && burst_valid[p] && aw_ready && queue_ready && ((pass == 0) == (p > int'(last_grant_r)))) begin
          burst_grant[p] = 1'b1;
          grant_valid    = 1'b1;
          grant_port     = PORT_W'(p);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_grant_r <= '0;
    end else begin
      last_grant_r <= grant_port;
    end
  end

  burst_t granted;
  always_comb begin
    granted.port = grant_port;
    granted.req  = burst[0];
    for (int p = 1; p < PORTS; p++) begin
      if (burst_grant[p]) begin
        granted.req = burst[p];
      end
    end
  end

  axi_ax_t aw_next;
  always_comb begin
    aw_next       = '0;
    aw_next.id    = port_id(grant_port);
    aw_next.addr  = granted.req.addr;
    aw_next.len   = AXI_LEN_W'(granted.req.len);
    aw_next.size  = AXI_SIZE_BEAT;
    aw_next.burst = AXI_BURST_INCR;
    aw_next.cache = AXI_CACHE_DEFAULT;
    aw_next.prot  = AXI_PROT_DEFAULT;
  end

  nv_skid #(
      .WIDTH($bits(axi_ax_t))
  ) u_aw_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(grant_valid),
      .o_ready(aw_ready),
      .i_data (aw_next),
      .o_valid(o_m_axi_awvalid),
      .i_ready(i_m_axi_awready),
      .o_data (o_m_axi_aw)
  );

  // bursts to send, in AW order
  logic head_valid;
  logic head_pop;
  burst_t head;
  logic [$clog2(5)-1:0] queue_count;

  nv_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(4)
  ) u_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(grant_valid),
      .o_push_ready(queue_ready),
      .i_push_data(granted),
      .o_pop_valid(head_valid),
      .i_pop_ready(head_pop),
      .o_pop_data(head),
      .o_count(queue_count)
  );

  // bounds of each job slot
  logic bounds_read;
  logic bounds_collide;
  job_bounds_t bounds_ram;
  job_bounds_t bounds_bypass_r;
  logic use_bypass_r;

  // stage 0: read the beat and the job's bounds
  logic s1_valid_r;
  logic s1_advance;
  logic s2_valid_r;
  logic s2_advance;
  logic s0_fire;
  logic [3:0] beat_index_r;
  logic s0_last;
  logic w_ready;

  assign s2_advance = !s2_valid_r || w_ready;
  assign s1_advance = !s1_valid_r || s2_advance;
  assign s0_fire    = head_valid && s1_advance;
  assign s0_last    = beat_index_r == head.req.len;
  assign head_pop   = s0_fire && s0_last;

  assign bounds_collide = i_bounds_valid && i_bounds_job == head.req.job;
  assign bounds_read    = s0_fire && !bounds_collide;

  nv_ram_1r1w #(
      .WIDTH($bits(job_bounds_t)),
      .DEPTH(MAX_JOBS)
  ) u_bounds (
      .i_clk(i_clk),
      .i_rd_en(bounds_read),
      .i_rd_addr(head.req.job),
      .o_rd_data(bounds_ram),
      .i_wr_en(i_bounds_valid),
      .i_wr_addr(i_bounds_job),
      .i_wr_data(i_bounds)
  );

  always_comb begin
    beat_read = '0;
    if (s0_fire) begin
      beat_read[head.port] = 1'b1;
    end
  end

  // stage 1 registers
  logic [PORT_W-1:0] s1_port_r;
  logic s1_last_r;
  job_t s1_job_r;
  axi_addr_t s1_addr_r;
  axi_addr_t s1_end_r;

  // bursts stay within 4 KB, so only the page offset is incremented
  axi_addr_t beat_addr;
  axi_addr_t beat_end;
  logic [7:0] end_offset;
  assign beat_addr = {head.req.addr[AXI_ADDR_W-1:12], head.req.addr[11:5] + 7'(beat_index_r), 5'd0};

  // the end of the last beat of a page is the next page, taken from an increment that runs beside the offset add
  assign end_offset = {1'b0, head.req.addr[11:5]} + 8'(beat_index_r) + 8'd1;
  assign beat_end   = end_offset[7] ? {head.req.addr[AXI_ADDR_W-1:12] + 1'b1, 12'd0}
                                    : {head.req.addr[AXI_ADDR_W-1:12], end_offset[6:0], 5'd0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r   <= 1'b0;
      beat_index_r <= '0;
    end else begin
      if (s1_advance) begin
        s1_valid_r <= head_valid;
      end
      if (s0_fire) begin
        beat_index_r <= s0_last ? '0 : beat_index_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_fire) begin
      s1_port_r       <= head.port;
      s1_last_r       <= s0_last;
      s1_job_r        <= head.req.job;
      s1_addr_r       <= beat_addr;
      s1_end_r        <= beat_end;
      use_bypass_r    <= bounds_collide;
      bounds_bypass_r <= i_bounds;
    end
  end

  // stage 1: the window compares, registered with the beat
  job_bounds_t bounds;
  mem_wr_data_t s1_beat;
  logic in_luma;
  logic in_chroma;
  logic in_ref;
  logic in_mf;
  logic in_context;

  assign bounds = use_bypass_r ? bounds_bypass_r : bounds_ram;
  always_comb begin
    s1_beat = beat[0];
    for (int p = 1; p < PORTS; p++) begin
      if (s1_port_r == PORT_W'(p)) begin
        s1_beat = beat[p];
      end
    end
  end

  assign in_luma    = s1_addr_r >= bounds.luma_lo && s1_end_r <= bounds.luma_hi;
  assign in_chroma  = s1_addr_r >= bounds.chroma_lo && s1_end_r <= bounds.chroma_hi;
  assign in_ref     = s1_addr_r >= bounds.ref_lo && s1_end_r <= bounds.ref_hi;
  assign in_mf      = s1_addr_r >= bounds.mf_lo && s1_end_r <= bounds.mf_hi;
  assign in_context = s1_addr_r >= bounds.context_lo && s1_end_r <= bounds.context_hi;

  logic [PORT_W-1:0] s2_port_r;
  logic s2_last_r;
  job_t s2_job_r;
  axi_addr_t s2_addr_r;
  mem_wr_data_t s2_beat_r;
  logic s2_picture_r;
  logic s2_motion_r;
  logic s2_context_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else if (s2_advance) begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && s2_advance) begin
      s2_port_r    <= s1_port_r;
      s2_last_r    <= s1_last_r;
      s2_job_r     <= s1_job_r;
      s2_addr_r    <= s1_addr_r;
      s2_beat_r    <= s1_beat;
      s2_picture_r <= in_luma || in_chroma || in_ref;
      s2_motion_r  <= in_mf;
      s2_context_r <= in_context;
    end
  end

  // stage 2: the strobes of a beat outside every window of its port are cleared
  logic in_window;

  always_comb begin
    case (s2_port_r)
      PORT_W'(WR_PORT_PIC): in_window = s2_picture_r;
      PORT_W'(WR_PORT_MFW): in_window = s2_motion_r;
      default:              in_window = s2_context_r;
    endcase
  end

  axi_w_t w_next;
  assign w_next.data = s2_beat_r.data;
  assign w_next.strb = in_window ? s2_beat_r.strb : '0;
  assign w_next.last = s2_last_r;

  logic s2_send;
  assign s2_send = s2_valid_r && w_ready;

  nv_skid #(
      .WIDTH($bits(axi_w_t))
  ) u_w_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s2_valid_r),
      .o_ready(w_ready),
      .i_data (w_next),
      .o_valid(o_m_axi_wvalid),
      .i_ready(i_m_axi_wready),
      .o_data (o_m_axi_w)
  );

  // drop flag
  logic dropped_r;
  logic burst_dropped;
  assign burst_dropped = dropped_r || !in_window;
  assign sent_dropped  = burst_dropped;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dropped_r <= 1'b0;
    end else if (s2_send) begin
      dropped_r <= s2_last_r ? 1'b0 : burst_dropped;
    end
  end

  // first dropped beat
  axi_addr_t drop_addr_r;
  axi_addr_t drop_addr;
  assign drop_addr = dropped_r ? drop_addr_r : s2_addr_r;

  always_ff @(posedge i_clk) begin
    if (s2_send) begin
      drop_addr_r <= drop_addr;
    end
  end

  always_comb begin
    sent_valid = '0;
    if (s2_send && s2_last_r) begin
      sent_valid[s2_port_r] = 1'b1;
    end
  end

  logic drop_err_valid_r;
  err_event_t drop_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_err_valid_r <= 1'b0;
    end else begin
      drop_err_valid_r <= s2_send && s2_last_r && burst_dropped;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_send && s2_last_r) begin
      drop_err_r            <= '0;
      drop_err_r.err_class  <= ERR_BUS;
      drop_err_r.detail     <= {1'b0, PORT_CODE_BASE + 3'(s2_port_r), BUS_KIND_DROPPED, 2'b00};
      drop_err_r.job        <= s2_job_r;
      drop_err_r.nal_offset <= drop_addr[31:0];
      drop_err_r.bit_offset <= 32'(drop_addr[AXI_ADDR_W-1:32]);
    end
  end

  assign o_drop_err_valid = drop_err_valid_r;
  assign o_drop_err       = drop_err_r;

  // write response slice, never stalls
  logic bready_r;
  logic b_valid_r;

  assign o_m_axi_bready = bready_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r  <= 1'b0;
      b_valid_r <= 1'b0;
    end else begin
      bready_r  <= 1'b1;
      b_valid_r <= i_m_axi_bvalid && o_m_axi_bready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_m_axi_bvalid && o_m_axi_bready) begin
      b_r <= i_m_axi_b;
    end
  end

  always_comb begin
    b_valid = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (b_valid_r && b_r.id == port_id(PORT_W'(p))) begin
        b_valid[p] = 1'b1;
      end
    end
  end

  // write error responses
  logic b_err_valid;
  err_event_t b_err;

  always_comb begin
    b_err_valid     = 1'b0;
    b_err           = '0;
    b_err.err_class = ERR_BUS;
    for (int p = 0; p < PORTS; p++) begin
      if (port_b_err_valid[p]) begin
        b_err_valid = 1'b1;
        b_err.job = port_b_err_job[p];
        b_err.detail = {1'b0, PORT_CODE_BASE + 3'(p), BUS_KIND_WRITE, port_b_err_resp[p]};
      end
    end
  end

  assign o_b_err_valid = b_err_valid;
  assign o_b_err       = b_err;

`ifndef SYNTHESIS
  property p_b_known_id;
    @(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> $onehot(
        b_valid
    );
  endproperty
  assert property (p_b_known_id);

  property p_beat_count;
    @(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> (s2_beat_r.last == s2_last_r);
  endproperty
  assert property (p_beat_count);

  property p_no_4k_cross;
    @(posedge i_clk) disable iff (!i_rst_n)
      grant_valid |-> (({1'b0, granted.req.addr[11:5]} + 8'(granted.req.len)) < 8'd128);
  endproperty
  assert property (p_no_4k_cross);

  property p_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) grant_valid |-> (granted.req.addr[4:0] == '0);
  endproperty
  assert property (p_aligned);

  property p_beat_end;
    @(posedge i_clk) disable iff (!i_rst_n) s0_fire |-> beat_end == beat_addr + AXI_ADDR_W'(BEAT_BYTES);
  endproperty
  assert property (p_beat_end);

  property p_queue_count;
    @(posedge i_clk) disable iff (!i_rst_n) head_valid == (queue_count != '0);
  endproperty
  assert property (p_queue_count);

  property p_one_b_err;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        port_b_err_valid
    );
  endproperty
  assert property (p_one_b_err);
`endif

endmodule
