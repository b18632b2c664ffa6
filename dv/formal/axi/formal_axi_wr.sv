module formal_axi_wr (
  input logic                           i_clk,
  input logic [2:0]                     i_req_valid,
  input nv_axi_pkg::mem_wr_req_t [2:0]  i_req,
  input logic [2:0]                     i_data_valid,
  input logic [2:0]                     i_data_strb,
  input logic                           i_bounds_valid,
  input nv_axi_pkg::job_bounds_t        i_bounds,
  input nv_pkg::job_t                   i_bounds_job,
  input logic                           i_m_axi_awready,
  input logic                           i_m_axi_wready,
  input logic                           i_m_axi_bvalid,
  input nv_axi_pkg::axi_b_t             i_m_axi_b
);
  import nv_axi_pkg::*;

  localparam int unsigned PORTS  = 3;
  localparam int unsigned JOBS   = 2;
  localparam int unsigned QUEUE  = 4;
  localparam int unsigned SENT   = 8;

  logic rst_n;
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end
  assign rst_n = !init_r;

  logic [PORTS-1:0]         req_ready;
  logic [PORTS-1:0]         data_ready;
  mem_wr_data_t [PORTS-1:0] data;
  logic                     awvalid;
  axi_ax_t                  aw;
  logic                     wvalid;
  axi_w_t                   w;
  logic                     bready;
  logic                     aw_fire;
  logic                     w_fire;

  assign aw_fire = awvalid && i_m_axi_awready;
  assign w_fire  = wvalid && i_m_axi_wready;

  nv_axi_pkg::job_bounds_t      bounds;
  nv_axi_pkg::mem_wr_req_t [2:0] req;

  // windows of each job slot, loaded once and before the slot's first write
  job_bounds_t      window_r[JOBS];
  logic [JOBS-1:0]  loaded_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      loaded_r <= '0;
    end else if (i_bounds_valid) begin
      loaded_r[i_bounds_job[0]] <= 1'b1;
      window_r[i_bounds_job[0]] <= bounds;
    end
  end

  // each port writes bursts of one length, aligned and inside a 4 KB page, for a loaded job; a beat's strobes
  // are all set or all clear
  logic [1:0] port_len[PORTS];
  logic [1:0] data_beat_r[PORTS];

  always_ff @(posedge i_clk) begin
    port_len <= port_len;
  end

  // addresses and windows in the low 8 KB (two pages), so the compares stay small

  always_comb begin
    bounds            = '0;
    bounds.luma_lo    = 40'(i_bounds.luma_lo[12:0]);
    bounds.luma_hi    = 40'(i_bounds.luma_hi[12:0]);
    bounds.chroma_lo  = 40'(i_bounds.chroma_lo[12:0]);
    bounds.chroma_hi  = 40'(i_bounds.chroma_hi[12:0]);
    bounds.ref_lo     = 40'(i_bounds.ref_lo[12:0]);
    bounds.ref_hi     = 40'(i_bounds.ref_hi[12:0]);
    bounds.mf_lo      = 40'(i_bounds.mf_lo[12:0]);
    bounds.mf_hi      = 40'(i_bounds.mf_hi[12:0]);
    bounds.context_lo = 40'(i_bounds.context_lo[12:0]);
    bounds.context_hi = 40'(i_bounds.context_hi[12:0]);
    for (int p = 0; p < PORTS; p++) begin
      req[p]      = i_req[p];
      req[p].addr = 40'(i_req[p].addr[12:0]);
    end
  end

  always_comb begin
    assume (!i_bounds_valid || (i_bounds_job < nv_pkg::job_t'(JOBS) && !loaded_r[i_bounds_job[0]]));
    for (int p = 0; p < PORTS; p++) begin
      assume (!i_req_valid[p] || (req[p].job < nv_pkg::job_t'(JOBS) && loaded_r[req[p].job[0]]
                                  && !(i_bounds_valid && i_bounds_job == req[p].job)));
      assume (!i_req_valid[p] || (req[p].len == 4'(port_len[p]) && req[p].addr[4:0] == '0
                                  && 13'(req[p].addr[11:5]) + 13'(port_len[p]) < 13'd128));
      data[p].data = '0;
      data[p].strb = {AXI_STRB_W{i_data_strb[p]}};
      data[p].last = data_beat_r[p] == port_len[p];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (!rst_n) begin
        data_beat_r[p] <= '0;
      end else if (i_data_valid[p] && data_ready[p]) begin
        data_beat_r[p] <= data[p].last ? '0 : data_beat_r[p] + 1'b1;
      end
    end
  end

  // requests of each port not yet on the bus, in order
  nv_axi_pkg::mem_wr_req_t asked_r[PORTS][QUEUE];
  logic [2:0]              asked_count_r[PORTS];
  logic [1:0]              aw_port;

  assign aw_port = aw.id == WID_PICTURE ? 2'd0 : (aw.id == WID_MOTION ? 2'd1 : 2'd2);

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (!rst_n) begin
        asked_count_r[p] <= '0;
      end else begin
        automatic logic [2:0] count = asked_count_r[p];
        if (aw_fire && aw_port == 2'(p) && count != '0) begin
          for (int e = 0; e < QUEUE - 1; e++) begin
            asked_r[p][e] <= asked_r[p][e+1];
          end
          count = count - 1'b1;
        end
        if (i_req_valid[p] && req_ready[p] && count != 3'(QUEUE)) begin
          asked_r[p][count[1:0]] <= req[p];
          count = count + 1'b1;
        end
        asked_count_r[p] <= count;
      end
    end
  end

  // bursts on the bus whose beats are not all sent: address, length, port and job
  axi_addr_t  sent_addr_r[SENT];
  logic [1:0] sent_len_r[SENT];
  logic [1:0] sent_port_r[SENT];
  logic       sent_job_r[SENT];
  logic [3:0] sent_count_r;
  logic [1:0] w_beat_r;
  logic [2:0] b_due_r[PORTS];
  nv_axi_pkg::mem_wr_req_t aw_asked;

  assign aw_asked = asked_r[aw_port][0];

  // the memory takes a beat only after its burst's address, and answers only completed bursts
  always_comb begin
    assume (!i_m_axi_wready || sent_count_r != '0);
    assume (!i_m_axi_bvalid || (i_m_axi_b.id inside {WID_PICTURE, WID_MOTION, WID_PARAM}
                                && b_due_r[i_m_axi_b.id == WID_PICTURE ? 0 : (i_m_axi_b.id == WID_MOTION ? 1 : 2)] != '0
                                && bready));
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      sent_count_r <= '0;
      w_beat_r     <= '0;
    end else begin
      automatic logic [3:0] count = sent_count_r;
      if (w_fire) begin
        w_beat_r <= w.last ? '0 : w_beat_r + 1'b1;
        if (w.last) begin
          for (int e = 0; e < SENT - 1; e++) begin
            sent_addr_r[e] <= sent_addr_r[e+1];
            sent_len_r[e]  <= sent_len_r[e+1];
            sent_port_r[e] <= sent_port_r[e+1];
            sent_job_r[e]  <= sent_job_r[e+1];
          end
          count = count - 1'b1;
        end
      end
      if (aw_fire && count != 4'(SENT)) begin
        sent_addr_r[count[2:0]] <= aw.addr;
        sent_len_r[count[2:0]]  <= aw.len[1:0];
        sent_port_r[count[2:0]] <= aw_port;
        sent_job_r[count[2:0]]  <= aw_asked.job[0];
        count = count + 1'b1;
      end
      sent_count_r <= count;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (!rst_n) begin
        b_due_r[p] <= '0;
      end else begin
        b_due_r[p] <= b_due_r[p] + 3'(w_fire && w.last && sent_port_r[0] == 2'(p))
                      - 3'(i_m_axi_bvalid && bready && i_m_axi_b.id == (p == 0 ? WID_PICTURE : (p == 1 ? WID_MOTION : WID_PARAM)));
      end
    end
  end

  // the beat on the bus and the windows it may fall in
  axi_addr_t   beat_lo;
  logic [40:0] beat_hi;
  job_bounds_t window;
  logic        in_window;

  assign beat_lo = sent_addr_r[0] + {w_beat_r, 5'd0};
  assign beat_hi = {1'b0, beat_lo} + 41'd32;
  assign window  = window_r[sent_job_r[0]];

  function automatic logic fits(input axi_addr_t lo, input axi_addr_t hi, input axi_addr_t start,
                                  input logic [40:0] stop);
    return start >= lo && stop <= {1'b0, hi};
  endfunction

  always_comb begin
    case (sent_port_r[0])
      2'd0: in_window = fits(window.luma_lo, window.luma_hi, beat_lo, beat_hi)
                     || fits(window.chroma_lo, window.chroma_hi, beat_lo, beat_hi)
                     || fits(window.ref_lo, window.ref_hi, beat_lo, beat_hi);
      2'd1: in_window = fits(window.mf_lo, window.mf_hi, beat_lo, beat_hi);
      default: in_window = fits(window.context_lo, window.context_hi, beat_lo, beat_hi);
    endcase
  end

  always_comb begin
    if (rst_n && aw_fire) begin
      // bursts of a port go out in request order, as asked
      a_aw_order: assert (asked_count_r[aw_port] != '0 && aw.addr == aw_asked.addr
                          && aw.len == 8'(aw_asked.len) && aw_port != 2'd3);
    end
    if (rst_n && w_fire) begin
      // a beat outside the windows of its port and job changes no byte
      a_bounds: assert (in_window || w.strb == '0);
      a_last: assert (w.last == (w_beat_r == sent_len_r[0]));
    end
  end

  // depth reached: a beat dropped, and a beat written
  always_comb begin
    if (rst_n) begin
      c_dropped: cover (w_fire && !in_window && sent_port_r[0] == 2'd0);
      c_written: cover (w_fire && in_window && w.strb != '0);
    end
  end

  nv_axi_wr #(
    .PORTS(PORTS),
    .BUFFER_DEPTH(4),
    .MAX_OUTSTANDING(2)
  ) u_wr (
    .i_clk(i_clk),
    .i_rst_n(rst_n),
    .i_req_valid(i_req_valid),
    .o_req_ready(req_ready),
    .i_req(req),
    .i_data_valid(i_data_valid),
    .o_data_ready(data_ready),
    .i_data(data),
    .o_rsp_valid(),
    .o_rsp(),
    .i_bounds_valid(i_bounds_valid),
    .i_bounds(bounds),
    .i_bounds_job(i_bounds_job),
    .o_m_axi_awvalid(awvalid),
    .i_m_axi_awready(i_m_axi_awready),
    .o_m_axi_aw(aw),
    .o_m_axi_wvalid(wvalid),
    .i_m_axi_wready(i_m_axi_wready),
    .o_m_axi_w(w),
    .i_m_axi_bvalid(i_m_axi_bvalid),
    .o_m_axi_bready(bready),
    .i_m_axi_b(i_m_axi_b),
    .o_drop_err_valid(),
    .o_drop_err(),
    .o_b_err_valid(),
    .o_b_err()
  );

endmodule
