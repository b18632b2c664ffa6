module nv_axi_rd #(
    parameter int unsigned PORTS = 5
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [PORTS-1:0] i_req_valid,
    output logic [PORTS-1:0] o_req_ready,
    input nv_axi_pkg::mem_rd_req_t [PORTS-1:0] i_req,
    output logic [PORTS-1:0] o_data_valid,
    output nv_axi_pkg::mem_rd_data_t o_data,
    output logic o_m_axi_arvalid,
    input logic i_m_axi_arready,
    output nv_axi_pkg::axi_ax_t o_m_axi_ar,
    input logic i_m_axi_rvalid,
    output logic o_m_axi_rready,
    input nv_axi_pkg::axi_r_t i_m_axi_r,
    output logic o_err_valid,
    output nv_pkg::err_event_t o_err
);
  import nv_pkg::*;
  import nv_axi_pkg::*;

  // requester ports
  localparam int unsigned RD_PORT_BS = 0;
  localparam int unsigned RD_PORT_DESC = 1;
  localparam int unsigned RD_PORT_PS = 2;
  localparam int unsigned RD_PORT_MF = 3;
  localparam int unsigned RD_PORT_REF = 4;

  // fixed burst attributes
  localparam logic [2:0] AXI_SIZE_BEAT = 3'($clog2(BEAT_BYTES));
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_DEFAULT = 4'b0011;
  localparam logic [2:0] AXI_PROT_DEFAULT = 3'b000;
  localparam logic [1:0] BUS_KIND_READ = 2'd0;

  localparam int unsigned CLASSES = 3 + NUM_REF_IDS;
  localparam int unsigned REQ_W = $bits(mem_rd_req_t);
  localparam int unsigned CREDIT_W = 4;
  localparam int unsigned PEND_W = JOB_W + 1;

  function automatic int unsigned class_credits(input int unsigned cls);
    int unsigned credits;
    case (cls)
      0:       credits = CREDITS_BITSTREAM;
      1:       credits = CREDITS_CONTROL;
      2:       credits = CREDITS_MOTION;
      default: credits = CREDITS_PER_REF;
    endcase
    return credits;
  endfunction

  // request class: bitstream, control (desc and ps), motion, then one per reference ID
  function automatic logic [3:0] port_class(input int unsigned port, input logic [2:0] sub_id);
    logic [3:0] cls;
    case (port)
      RD_PORT_BS:   cls = 4'd0;
      RD_PORT_DESC: cls = 4'd1;
      RD_PORT_PS:   cls = 4'd1;
      RD_PORT_MF:   cls = 4'd2;
      default:      cls = 4'd3 + 4'(sub_id);
    endcase
    return cls;
  endfunction

  function automatic axi_id_t class_id(input logic [3:0] cls);
    axi_id_t id;
    case (cls)
      4'd0:    id = RID_BITSTREAM;
      4'd1:    id = RID_CONTROL;
      4'd2:    id = RID_MOTION;
      default: id = RID_REF_BASE + AXI_ID_W'(cls - 4'd3);
    endcase
    return id;
  endfunction

  function automatic logic [3:0] id_class(input axi_id_t id);
    logic [3:0] cls;
    if (id >= RID_REF_BASE) begin
      cls = 4'd3 + 4'(id - RID_REF_BASE);
    end else begin
      cls = 4'(id);
    end
    return cls;
  endfunction

  // request slices
  logic [PORTS-1:0] held_valid;
  logic [PORTS-1:0] held_pop;
  logic [PORTS-1:0] slice_ready;

  // no request is taken while reset is asserted
  assign o_req_ready = i_rst_n ? slice_ready : '0;
  mem_rd_req_t [PORTS-1:0] held;

  for (genvar p = 0; p < PORTS; p++) begin : g_req
    nv_skid #(
        .WIDTH(REQ_W)
    ) u_req_slice (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_req_valid[p]),
        .o_ready(slice_ready[p]),
        .i_data (i_req[p]),
        .o_valid(held_valid[p]),
        .i_ready(held_pop[p]),
        .o_data (held[p])
    );
  end

  // credits and arbitration
  logic [CREDIT_W-1:0] credit_r[CLASSES];
  logic [CREDIT_W-1:0] credit_nxt[CLASSES];
  logic [CLASSES-1:0] credit_left_r;
  logic [PORTS-1:0] eligible;
  logic [PORTS-1:0] grant;
  logic [$clog2(PORTS)-1:0] last_grant_r;
  logic [$clog2(PORTS)-1:0] last_grant_nxt;
  logic [3:0] grant_class;
  logic grant_valid;
  logic ar_ready;
  logic [CLASSES-1:0] pend_full;

  // desc and ps share the control ID and take turns on it
  logic control_turn_ps_r;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      logic [3:0] cls;
      cls = port_class(p, held[p].sub_id);
      eligible[p] = held_valid[p] && credit_left_r[cls];
    end
    if (eligible[RD_PORT_DESC] && eligible[RD_PORT_PS]) begin
      eligible[control_turn_ps_r?RD_PORT_DESC : RD_PORT_PS] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      control_turn_ps_r <= 1'b0;
    end else if (grant[RD_PORT_DESC] || grant[RD_PORT_PS]) begin
      control_turn_ps_r <= grant[RD_PORT_DESC];
    end
  end

  always_comb begin
    grant          = '0;
    grant_valid    = 1'b0;
    grant_class    = '0;
    last_grant_nxt = last_grant_r;
    // ports after the last grant first, then the others
    for (int pass = 0; pass < 2; pass++) begin
      for (int p = 0; p < PORTS; p++) begin
        if (!grant_valid && eligible[p] && ar_ready && ((pass == 0) == (p > int'(last_grant_r)))) begin
          grant[p]       = 1'b1;
          grant_valid    = 1'b1;
          grant_class    = port_class(p, held[p].sub_id);
          last_grant_nxt = ($clog2(PORTS))'(p);
        end
      end
    end
  end

  assign held_pop = grant;

  mem_rd_req_t granted;
  always_comb begin
    granted = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (grant[p]) begin
        granted = held[p];
      end
    end
  end

  // address channel slice
  axi_ax_t ar_next;
  always_comb begin
    ar_next       = '0;
    ar_next.id    = class_id(grant_class);
    ar_next.addr  = granted.addr;
    ar_next.len   = AXI_LEN_W'(granted.len);
    ar_next.size  = AXI_SIZE_BEAT;
    ar_next.burst = AXI_BURST_INCR;
    ar_next.cache = AXI_CACHE_DEFAULT;
    ar_next.prot  = AXI_PROT_DEFAULT;
  end

  nv_skid #(
      .WIDTH($bits(axi_ax_t))
  ) u_ar_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(grant_valid),
      .o_ready(ar_ready),
      .i_data (ar_next),
      .o_valid(o_m_axi_arvalid),
      .i_ready(i_m_axi_arready),
      .o_data (o_m_axi_ar)
  );

  // read data slice, never stalls
  logic   rready_r;
  logic   r_valid_r;
  axi_r_t r_r;

  assign o_m_axi_rready = rready_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r  <= 1'b0;
      r_valid_r <= 1'b0;
    end else begin
      rready_r  <= 1'b1;
      r_valid_r <= i_m_axi_rvalid && o_m_axi_rready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_m_axi_rvalid && o_m_axi_rready) begin
      r_r <= i_m_axi_r;
    end
  end

  // outstanding reads per class: job and, on the control ID, the requesting port
  logic [3:0] r_class;
  logic r_error;
  logic r_done;
  logic [CLASSES-1:0] pend_push;
  logic [CLASSES-1:0] pend_pop;
  logic [CLASSES-1:0] pend_valid;
  logic [PEND_W-1:0] pend_head[16];
  logic [PEND_W-1:0] pend_in;

  assign r_class = id_class(r_r.id);
  assign r_error = r_r.resp[1];
  assign r_done  = r_valid_r && r_r.last;
  assign pend_in = {grant[RD_PORT_PS], granted.job};

  // classes beyond the last read as empty, so the 4-bit class index stays in range
  for (genvar c = CLASSES; c < 16; c++) begin : g_pend_unused
    assign pend_head[c] = '0;
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_pend
    localparam int unsigned DEPTH = class_credits(c);
    logic [$clog2(DEPTH+1)-1:0] count;
    logic push_ready;

    assign pend_push[c] = grant_valid && grant_class == 4'(c);
    assign pend_pop[c]  = r_done && r_class == 4'(c);
    assign pend_full[c] = !push_ready;

    nv_fifo #(
        .WIDTH(PEND_W),
        .DEPTH(DEPTH)
    ) u_pend (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_push_valid(pend_push[c]),
        .o_push_ready(push_ready),
        .i_push_data(pend_in),
        .o_pop_valid(pend_valid[c]),
        .i_pop_ready(pend_pop[c]),
        .o_pop_data(pend_head[c]),
        .o_count(count)
    );

    always_comb begin
      credit_nxt[c] = credit_r[c];
      if (pend_push[c] && !pend_pop[c]) begin
        credit_nxt[c] = credit_r[c] - 1'b1;
      end else if (pend_pop[c] && !pend_push[c]) begin
        credit_nxt[c] = credit_r[c] + 1'b1;
      end
    end

    // the credit test is registered to keep the compare out of the arbiter's path
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        credit_r[c]      <= CREDIT_W'(DEPTH);
        credit_left_r[c] <= 1'b1;
      end else begin
        credit_r[c]      <= credit_nxt[c];
        credit_left_r[c] <= credit_nxt[c] != '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_grant_r <= '0;
    end else begin
      last_grant_r <= last_grant_nxt;
    end
  end

  // routing of read beats
  logic [PEND_W-1:0] r_head;
  logic [ PORTS-1:0] r_port;
  assign r_head = pend_head[r_class];

  always_comb begin
    r_port = '0;
    case (r_class)
      4'd0:    r_port[RD_PORT_BS] = 1'b1;
      4'd1:    r_port[r_head[JOB_W] ? RD_PORT_PS : RD_PORT_DESC] = 1'b1;
      4'd2:    r_port[RD_PORT_MF] = 1'b1;
      default: r_port[RD_PORT_REF] = 1'b1;
    endcase
  end

  logic [PORTS-1:0] data_valid_r;
  mem_rd_data_t data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_valid_r <= '0;
    end else begin
      data_valid_r <= r_valid_r ? r_port : '0;
    end
  end

  // one beat a cycle, so every port shares the data register
  always_ff @(posedge i_clk) begin
    if (r_valid_r) begin
      data_r.sub_id <= r_class >= 4'd3 ? 3'(r_class - 4'd3) : 3'd0;
      data_r.data   <= r_error ? '0 : r_r.data;
      data_r.last   <= r_r.last;
      data_r.error  <= r_error;
    end
  end

  assign o_data_valid = data_valid_r;
  assign o_data       = data_r;

  // one bus error event per failing burst, for the ports whose requester records none itself
  logic [15:0] err_seen_r;
  logic [15:0] err_seen_nxt;
  logic err_recorded;
  logic err_raise;
  logic err_valid_r;
  err_event_t err_r;

  // nv_bsdma records bitstream and descriptor errors with their job offset, and nv_inter records reference
  // errors for every picture waiting on the tile, so a record here would be a second one
  assign err_recorded = r_port[RD_PORT_PS] || r_port[RD_PORT_MF];
  assign err_raise    = r_valid_r && r_error && err_recorded && !err_seen_r[r_class];

  always_comb begin
    err_seen_nxt = err_seen_r;
    if (r_valid_r && r_error) begin
      err_seen_nxt[r_class] = 1'b1;
    end
    if (r_done) begin
      err_seen_nxt[r_class] = 1'b0;
    end
    err_seen_nxt[15:CLASSES] = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_seen_r  <= '0;
      err_valid_r <= 1'b0;
    end else begin
      err_seen_r  <= err_seen_nxt;
      err_valid_r <= err_raise;
    end
  end

  logic [2:0] r_port_code;
  always_comb begin
    r_port_code = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (r_port[p]) begin
        r_port_code = 3'(p);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_raise) begin
      err_r           <= '0;
      err_r.err_class <= ERR_BUS;
      err_r.detail    <= {1'b0, r_port_code, BUS_KIND_READ, r_r.resp};
      err_r.job       <= r_head[JOB_W-1:0];
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

`ifndef SYNTHESIS
  property p_r_expected;
    @(posedge i_clk) disable iff (!i_rst_n)
      r_valid_r |-> ((r_r.id <= RID_MOTION || r_r.id >= RID_REF_BASE) && pend_valid[r_class]);
  endproperty
  assert property (p_r_expected);

  property p_no_4k_cross;
    @(posedge i_clk) disable iff (!i_rst_n)
      grant_valid |-> (({1'b0, granted.addr[11:5]} + 8'(granted.len)) < 8'd128);
  endproperty
  assert property (p_no_4k_cross);

  property p_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) grant_valid |-> (granted.addr[4:0] == '0);
  endproperty
  assert property (p_aligned);

  property p_push_room;
    @(posedge i_clk) disable iff (!i_rst_n) (pend_push & pend_full) == '0;
  endproperty
  assert property (p_push_room);

  for (genvar c = 0; c < CLASSES; c++) begin : g_credit_check
    property p_credit_balance;
      @(posedge i_clk) disable iff (!i_rst_n)
        int'(credit_r[c]) + int'(g_pend[c].count) == int'(class_credits(
          c
      ));
    endproperty
    assert property (p_credit_balance);

    property p_credit_left;
      @(posedge i_clk) disable iff (!i_rst_n) credit_left_r[c] == (credit_r[c] != '0);
    endproperty
    assert property (p_credit_left);
  end

  property p_ref_id;
    @(posedge i_clk) disable iff (!i_rst_n)
      grant[RD_PORT_REF] |-> (grant_class == 4'd3 + 4'(granted.sub_id));
  endproperty
  assert property (p_ref_id);

  property p_one_grant;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        grant
    );
  endproperty
  assert property (p_one_grant);

  property p_rready_high;
    @(posedge i_clk) disable iff (!i_rst_n) rready_r |=> o_m_axi_rready;
  endproperty
  assert property (p_rready_high);
`endif

endmodule
