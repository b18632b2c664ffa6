module nv_bsdma #(
    parameter int unsigned NUM_STREAMS = 16,
    parameter int unsigned MAX_PIC_WIDTH = 4096,
    parameter int unsigned MAX_PIC_HEIGHT = 2176,
    parameter int unsigned MAX_BIT_DEPTH = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_job_valid,
    output logic o_job_ready,
    input nv_pkg::job_start_t i_job,
    input logic i_kill_valid,
    input nv_pkg::job_t i_kill,
    output logic o_desc_rd_req_valid,
    input logic i_desc_rd_req_ready,
    output nv_axi_pkg::mem_rd_req_t o_desc_rd_req,
    input logic i_desc_rd_data_valid,
    input nv_axi_pkg::mem_rd_data_t i_desc_rd_data,
    output logic o_bs_rd_req_valid,
    input logic i_bs_rd_req_ready,
    output nv_axi_pkg::mem_rd_req_t o_bs_rd_req,
    input logic i_bs_rd_data_valid,
    input nv_axi_pkg::mem_rd_data_t i_bs_rd_data,
    output nv_pkg::ring_port_t o_hring,
    input nv_pkg::ring_ctl_t i_hring_ctl,
    output nv_pkg::ring_port_t o_dring,
    input nv_pkg::ring_ctl_t i_dring_ctl,
    output logic o_la_valid,
    input logic i_la_ready,
    output nv_pkg::lookahead_t o_la,
    output logic o_err_valid,
    output nv_pkg::err_event_t o_err
);

  import nv_pkg::*;
  import nv_axi_pkg::*;
  import nv_bsdma_pkg::*;

  // requester 0 is the look-ahead path, requester 1 the ring path
  localparam int unsigned NUM_PATHS = 2;
  localparam int unsigned PATH_LA = 0;
  localparam int unsigned PATH_RING = 1;
  localparam int unsigned PATH_CREDITS = CREDITS_BITSTREAM / NUM_PATHS;
  localparam int unsigned RING_WORDS = 256;


  logic              start_ready      [NUM_PATHS];
  logic              desc_req_valid   [NUM_PATHS];
  mem_rd_req_t       desc_req         [NUM_PATHS];
  logic              desc_rsp_valid   [NUM_PATHS];
  logic              bs_req_valid     [NUM_PATHS];
  mem_rd_req_t       bs_req           [NUM_PATHS];
  logic              bs_rsp_valid     [NUM_PATHS];
  logic              lanes_valid      [NUM_PATHS];
  lanes_t            lanes            [NUM_PATHS];
  logic        [2:0] take_bytes       [NUM_PATHS];
  logic              take_marker      [NUM_PATHS];
  logic              rec_valid        [NUM_PATHS];
  logic              rec_ready        [NUM_PATHS];
  nal_rec_t          rec              [NUM_PATHS];
  logic              err_valid        [NUM_PATHS];
  err_event_t        err              [NUM_PATHS];

  logic              desc_grant;
  logic              desc_lock_r;
  logic              desc_lock_sel_r;
  logic              desc_prio_r;
  logic              desc_owner;
  logic              desc_owner_valid;
  logic              bs_grant;
  logic              bs_lock_r;
  logic              bs_lock_sel_r;
  logic              bs_prio_r;
  logic              bs_owner;
  logic              bs_owner_valid;
  logic              desc_order_ready;
  logic              bs_order_ready;
  logic        [1:0] desc_order_count;
  logic        [3:0] bs_order_count;

  // job hand-off from the look-ahead path to the ring path
  logic              handoff_valid_r;
  job_t              handoff_job_r;
  addr_t             handoff_desc_r;
  logic              handoff_killed_r;
  logic              job_pop;
  logic              handoff_take;
  logic              pop_killed;

  assign o_job_ready  = i_rst_n && start_ready[PATH_LA] && !handoff_valid_r;
  assign job_pop      = i_job_valid && o_job_ready;
  assign handoff_take = handoff_valid_r && start_ready[PATH_RING];
  assign pop_killed   = i_kill_valid && i_kill == i_job.job;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handoff_valid_r  <= 1'b0;
      handoff_killed_r <= 1'b0;
    end else if (job_pop) begin
      handoff_valid_r  <= 1'b1;
      handoff_killed_r <= pop_killed;
    end else begin
      if (handoff_take) begin
        handoff_valid_r <= 1'b0;
      end
      if (i_kill_valid && handoff_valid_r && i_kill == handoff_job_r) begin
        handoff_killed_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_pop) begin
      handoff_job_r  <= i_job.job;
      handoff_desc_r <= i_job.rec.desc_addr;
    end
  end

  // fetch paths
  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_path
    nv_bsdma_fetch #(
        .CREDITS(PATH_CREDITS),
        .QUEUE_BEATS(32),
        .MAX_BURST_BEATS(8),
        .REPORT(p == PATH_RING)
    ) u_fetch (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_start_valid(p == PATH_LA ? job_pop : handoff_take),
        .o_start_ready(start_ready[p]),
        .i_start_job(p == PATH_LA ? i_job.job : handoff_job_r),
        .i_start_desc(p == PATH_LA ? i_job.rec.desc_addr : handoff_desc_r),
        .i_start_killed(p == PATH_LA ? 1'b0 : handoff_killed_r),
        .i_kill_valid(i_kill_valid),
        .i_kill(i_kill),
        .o_desc_req_valid(desc_req_valid[p]),
        .i_desc_req_ready(i_desc_rd_req_ready && desc_grant == 1'(p)),
        .o_desc_req(desc_req[p]),
        .i_desc_rsp_valid(desc_rsp_valid[p]),
        .i_desc_rsp(i_desc_rd_data),
        .o_bs_req_valid(bs_req_valid[p]),
        .i_bs_req_ready(i_bs_rd_req_ready && bs_grant == 1'(p)),
        .o_bs_req(bs_req[p]),
        .i_bs_rsp_valid(bs_rsp_valid[p]),
        .i_bs_rsp(i_bs_rd_data),
        .o_lanes_valid(lanes_valid[p]),
        .o_lanes(lanes[p]),
        .i_take_bytes(take_bytes[p]),
        .i_take_marker(take_marker[p]),
        .o_err_valid(err_valid[p]),
        .o_err(err[p])
    );

    nv_bsdma_nal u_nal (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_lanes_valid(lanes_valid[p]),
        .i_lanes(lanes[p]),
        .o_take_bytes(take_bytes[p]),
        .o_take_marker(take_marker[p]),
        .o_rec_valid(rec_valid[p]),
        .i_rec_ready(rec_ready[p]),
        .o_rec(rec[p])
    );
  end

  assign o_err_valid = err_valid[PATH_RING];
  assign o_err       = err[PATH_RING];

  // shared read ports: a grant holds while its request waits, data returns in request order
  always_comb begin
    if (desc_lock_r) begin
      desc_grant = desc_lock_sel_r;
    end else if (desc_req_valid[0] && desc_req_valid[1]) begin
      desc_grant = desc_prio_r;
    end else begin
      desc_grant = desc_req_valid[1];
    end
    if (bs_lock_r) begin
      bs_grant = bs_lock_sel_r;
    end else if (bs_req_valid[0] && bs_req_valid[1]) begin
      bs_grant = bs_prio_r;
    end else begin
      bs_grant = bs_req_valid[1];
    end
  end

  assign o_desc_rd_req_valid = desc_grant ? desc_req_valid[1] : desc_req_valid[0];
  assign o_desc_rd_req       = desc_grant ? desc_req[1] : desc_req[0];
  assign o_bs_rd_req_valid   = bs_grant ? bs_req_valid[1] : bs_req_valid[0];
  assign o_bs_rd_req         = bs_grant ? bs_req[1] : bs_req[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_lock_r     <= 1'b0;
      desc_lock_sel_r <= 1'b0;
      desc_prio_r     <= 1'b0;
      bs_lock_r       <= 1'b0;
      bs_lock_sel_r   <= 1'b0;
      bs_prio_r       <= 1'b0;
    end else begin
      desc_lock_r     <= o_desc_rd_req_valid && !i_desc_rd_req_ready;
      desc_lock_sel_r <= desc_grant;
      if (o_desc_rd_req_valid && i_desc_rd_req_ready) begin
        desc_prio_r <= !desc_grant;
      end
      bs_lock_r     <= o_bs_rd_req_valid && !i_bs_rd_req_ready;
      bs_lock_sel_r <= bs_grant;
      if (o_bs_rd_req_valid && i_bs_rd_req_ready) begin
        bs_prio_r <= !bs_grant;
      end
    end
  end

  nv_fifo #(
      .WIDTH(1),
      .DEPTH(NUM_PATHS)
  ) u_desc_order (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(o_desc_rd_req_valid && i_desc_rd_req_ready),
      .o_push_ready(desc_order_ready),
      .i_push_data(desc_grant),
      .o_pop_valid(desc_owner_valid),
      .i_pop_ready(i_desc_rd_data_valid),
      .o_pop_data(desc_owner),
      .o_count(desc_order_count)
  );

  nv_fifo #(
      .WIDTH(1),
      .DEPTH(CREDITS_BITSTREAM)
  ) u_bs_order (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(o_bs_rd_req_valid && i_bs_rd_req_ready),
      .o_push_ready(bs_order_ready),
      .i_push_data(bs_grant),
      .o_pop_valid(bs_owner_valid),
      .i_pop_ready(i_bs_rd_data_valid && i_bs_rd_data.last),
      .o_pop_data(bs_owner),
      .o_count(bs_order_count)
  );

  assign desc_rsp_valid[0] = i_desc_rd_data_valid && !desc_owner;
  assign desc_rsp_valid[1] = i_desc_rd_data_valid && desc_owner;
  assign bs_rsp_valid[0]   = i_bs_rd_data_valid && !bs_owner;
  assign bs_rsp_valid[1]   = i_bs_rd_data_valid && bs_owner;

  // look-ahead records
  nv_bsdma_la u_la (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rec_valid(rec_valid[PATH_LA]),
      .o_rec_ready(rec_ready[PATH_LA]),
      .i_rec(rec[PATH_LA]),
      .o_la_valid(o_la_valid),
      .i_la_ready(i_la_ready),
      .o_la(o_la)
  );

  // ring writes: NAL units go to the two rings alternately
  logic             cur_open_r;
  logic             cur_sel_r;
  logic             alloc_sel_r;
  logic             ring_free      [NUM_PATHS];
  logic             ring_wr_ready  [NUM_PATHS];
  logic             ring_done      [NUM_PATHS];
  ring_port_t       ring_port      [NUM_PATHS];
  ring_port_t       ring_port_nxt  [NUM_PATHS];
  logic             ring_alloc     [NUM_PATHS];
  logic             ring_wr        [NUM_PATHS];
  logic             ring_close     [NUM_PATHS];
  logic       [5:0] ring_advance   [NUM_PATHS];
  logic             ring_done_pulse[NUM_PATHS];
  nal_rec_t         ring_rec;
  logic             rec_take;
  logic             needs_write;
  logic             needs_alloc;

  assign ring_rec = rec[PATH_RING];
  assign needs_write = cur_open_r;
  assign needs_alloc = ring_rec.open || ring_rec.job_end;
  assign rec_ready[PATH_RING] = (!needs_write || ring_wr_ready[cur_sel_r])
                                && (!needs_alloc || ring_free[alloc_sel_r]);
  assign rec_take = rec_valid[PATH_RING] && rec_ready[PATH_RING];

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      ring_wr[r]    = rec_take && cur_open_r && cur_sel_r == 1'(r);
      ring_close[r] = ring_wr[r] && ring_rec.close;
      ring_alloc[r] = rec_take && needs_alloc && alloc_sel_r == 1'(r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_open_r  <= 1'b0;
      cur_sel_r   <= 1'b0;
      alloc_sel_r <= 1'b0;
    end else if (rec_take) begin
      if (ring_rec.close) begin
        cur_open_r <= 1'b0;
      end
      if (ring_rec.open) begin
        cur_open_r <= 1'b1;
        cur_sel_r  <= alloc_sel_r;
      end
      if (needs_alloc) begin
        alloc_sel_r <= !alloc_sel_r;
      end
    end
  end

  // read ports: the header port takes NAL units in allocation order, the data port in hand-over order
  logic       hdr_sel_r;
  logic       hdr_sel_nxt;
  logic       data_sel_r;
  logic       data_sel_nxt;
  logic       data_owned_r   [2];
  logic       data_owned_nxt [2];
  logic       done_nxt       [2];
  logic       hdr_valid;
  logic       hdr_valid_r;
  logic       hdr_valid_nxt;
  ring_port_t hring_r;
  logic       data_valid;
  logic       data_valid_r;
  logic       data_valid_nxt;
  ring_port_t dring_r;
  logic       hdr_finish;

  assign hdr_valid  = hdr_valid_r;
  assign data_valid = data_valid_r;
  assign hdr_finish = hdr_valid && (i_hring_ctl.handover || i_hring_ctl.done);

  // both ports are registers loaded from the selected ring's next state, so the consumers' paths start
  // at a register and meet no ring select
  always_comb begin
    o_hring       = hring_r;
    o_hring.valid = hdr_valid_r;
    o_dring       = dring_r;
    o_dring.valid = data_valid_r;
  end

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      ring_advance[r]    = '0;
      ring_done_pulse[r] = 1'b0;
      if (hdr_valid && hdr_sel_r == 1'(r)) begin
        ring_advance[r]    = i_hring_ctl.advance;
        ring_done_pulse[r] = i_hring_ctl.done;
      end
      if (data_valid && data_sel_r == 1'(r)) begin
        ring_advance[r]    = i_dring_ctl.advance;
        ring_done_pulse[r] = i_dring_ctl.done;
      end
      data_owned_nxt[r] = ring_alloc[r] ? 1'b0
                          : data_owned_r[r] || (hdr_valid && hdr_sel_r == 1'(r) && i_hring_ctl.handover
                                                && !i_hring_ctl.done);
      done_nxt[r] = !ring_alloc[r] && (ring_done[r] || ring_done_pulse[r]);
    end

    hdr_sel_nxt = i_rst_n && (hdr_finish ? !hdr_sel_r : hdr_sel_r);
    hdr_valid_nxt = i_rst_n && ring_port_nxt[hdr_sel_nxt].valid && !data_owned_nxt[hdr_sel_nxt]
                    && !done_nxt[hdr_sel_nxt];

    // the oldest ring handed over stays selected until its consumer is done
    data_sel_nxt = data_sel_r;
    if (!(data_owned_nxt[data_sel_r] && !done_nxt[data_sel_r])
        && data_owned_nxt[!data_sel_r] && !done_nxt[!data_sel_r]) begin
      data_sel_nxt = !data_sel_r;
    end
    if (!i_rst_n) begin
      data_sel_nxt = 1'b0;
    end
    data_valid_nxt = i_rst_n && ring_port_nxt[data_sel_nxt].valid && data_owned_nxt[data_sel_nxt]
                     && !done_nxt[data_sel_nxt];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_owned_r[0] <= 1'b0;
      data_owned_r[1] <= 1'b0;
    end else begin
      data_owned_r[0] <= data_owned_nxt[0];
      data_owned_r[1] <= data_owned_nxt[1];
    end
  end

  always_ff @(posedge i_clk) begin
    hdr_sel_r    <= hdr_sel_nxt;
    hdr_valid_r  <= hdr_valid_nxt;
    hring_r      <= ring_port_nxt[hdr_sel_nxt];
    data_sel_r   <= data_sel_nxt;
    data_valid_r <= data_valid_nxt;
    dring_r      <= ring_port_nxt[data_sel_nxt];
  end

  for (genvar r = 0; r < 2; r++) begin : g_ring
    nv_bsdma_ring #(
        .WORDS(RING_WORDS)
    ) u_ring (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_alloc(ring_alloc[r]),
        .i_alloc_job(ring_rec.job),
        .i_alloc_offset(ring_rec.nal_offset),
        .i_alloc_marker(ring_rec.job_end),
        .o_free(ring_free[r]),
        .i_wr(ring_wr[r]),
        .i_wr_count(ring_rec.count),
        .i_wr_bytes(ring_rec.bytes),
        .i_wr_epb(ring_rec.epb),
        .i_wr_pending_zeros(ring_rec.pending_zeros),
        .i_close(ring_close[r]),
        .o_wr_ready(ring_wr_ready[r]),
        .i_advance(ring_advance[r]),
        .i_done(ring_done_pulse[r]),
        .o_done(ring_done[r]),
        .o_port(ring_port[r]),
        .o_port_nxt(ring_port_nxt[r])
    );
  end

  // the job record beyond its slot and first descriptor is for other units
  logic unused_bits;
  assign unused_bits = ^{i_job.context_base, i_job.rec.max_height, i_job.rec.max_width, i_job.rec.pitch,
                         i_job.rec.mf_base, i_job.rec.chroma_base, i_job.rec.luma_base, i_job.rec.flags,
                         i_job.rec.tag, i_job.rec.stream, i_dring_ctl.handover, desc_order_ready,
                         bs_order_ready, desc_order_count, bs_order_count, 32'(NUM_STREAMS),
                         32'(MAX_PIC_WIDTH), 32'(MAX_PIC_HEIGHT), 32'(MAX_BIT_DEPTH)};

`ifndef SYNTHESIS
  property p_order_room;
    @(posedge i_clk) disable iff (!i_rst_n)
      (!(o_desc_rd_req_valid && i_desc_rd_req_ready) || desc_order_ready)
      && (!(o_bs_rd_req_valid && i_bs_rd_req_ready) || bs_order_ready);
  endproperty
  assert property (p_order_room);

  property p_desc_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_desc_rd_req_valid && !i_desc_rd_req_ready |=> o_desc_rd_req_valid && $stable(
        o_desc_rd_req
    );
  endproperty
  assert property (p_desc_hold);

  property p_bs_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_bs_rd_req_valid && !i_bs_rd_req_ready |=> o_bs_rd_req_valid && $stable(
        o_bs_rd_req
    );
  endproperty
  assert property (p_bs_hold);

  property p_desc_rsp_owner;
    @(posedge i_clk) disable iff (!i_rst_n) i_desc_rd_data_valid |-> desc_owner_valid;
  endproperty
  assert property (p_desc_rsp_owner);

  property p_bs_rsp_owner;
    @(posedge i_clk) disable iff (!i_rst_n) i_bs_rd_data_valid |-> bs_owner_valid;
  endproperty
  assert property (p_bs_rsp_owner);

  property p_no_marker_handover;
    @(posedge i_clk) disable iff (!i_rst_n) hdr_valid && i_hring_ctl.handover |-> !o_hring.job_end;
  endproperty
  assert property (p_no_marker_handover);

  property p_hdr_advance;
    @(posedge i_clk) disable iff (!i_rst_n) hdr_valid |-> i_hring_ctl.advance <= o_hring.avail;
  endproperty
  assert property (p_hdr_advance);

  property p_data_advance;
    @(posedge i_clk) disable iff (!i_rst_n) data_valid |-> i_dring_ctl.advance <= o_dring.avail;
  endproperty
  assert property (p_data_advance);

  // the registered ports show what a select of the rings' own ports would
  function automatic ring_port_t port_fields(ring_port_t port);
    port_fields       = port;
    port_fields.valid = 1'b0;
  endfunction

  property p_dring_copy;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_dring.valid == (ring_port[data_sel_r].valid && data_owned_r[data_sel_r] && !ring_done[data_sel_r])
      && port_fields(
        o_dring
    ) === port_fields(
        ring_port[data_sel_r]
    );
  endproperty
  assert property (p_dring_copy);

  property p_hring_copy;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_hring.valid == (ring_port[hdr_sel_r].valid && !data_owned_r[hdr_sel_r] && !ring_done[hdr_sel_r])
      && port_fields(
        o_hring
    ) === port_fields(
        ring_port[hdr_sel_r]
    );
  endproperty
  assert property (p_hring_copy);

  property p_alloc_free;
    @(posedge i_clk) disable iff (!i_rst_n) rec_take && needs_alloc |-> ring_free[alloc_sel_r];
  endproperty
  assert property (p_alloc_free);
`endif

endmodule
