module tb_nv_axi;
  import nv_pkg::*;
  import nv_axi_pkg::*;

  localparam int unsigned RD_PORTS = 5;
  localparam int unsigned WR_PORTS = 3;
  localparam int unsigned RD_QUEUES = RD_PORTS * 8;
  localparam logic [39:0] WR_REGION[WR_PORTS] = '{
      40'h10_0000_0000,
      40'h20_0000_0000,
      40'h30_0000_0000
  };
  localparam logic [39:0] JOB_SPAN = 40'h1_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  string test;
  int unsigned backpressure;
  int unsigned error_rate;
  int unsigned drop_rate;
  int unsigned traffic_cycles;
  int unsigned watchdog_cycles;
  longint unsigned cycle;
  int unsigned failures;
  logic traffic_on;

  // DUT ports
  logic
      awvalid,
      awready,
      wvalid,
      wready,
      wlast,
      bvalid,
      bready,
      arvalid,
      arready,
      rvalid,
      rready,
      rlast;
  logic [3:0] awid, arid, bid, rid;
  logic [39:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic [255:0] wdata, rdata;
  logic [31:0] wstrb;
  logic [RD_PORTS-1:0] rd_req_valid, rd_req_ready, rd_data_valid;
  mem_rd_req_t  rd_req [RD_PORTS];
  mem_rd_data_t rd_data[RD_PORTS];
  logic [WR_PORTS-1:0] wr_req_valid, wr_req_ready, wr_data_valid, wr_data_ready, wr_rsp_valid;
  mem_wr_req_t wr_req[WR_PORTS];
  mem_wr_data_t wr_data[WR_PORTS];
  mem_wr_rsp_t wr_rsp[WR_PORTS];
  logic bounds_valid;
  job_bounds_t bounds;
  job_t bounds_job;
  logic err_valid;
  err_event_t err;
  logic [AXI_ERR_QUEUES-1:0] err_lost;
  job_t [AXI_ERR_QUEUES-1:0] err_lost_job;
  logic [MAX_JOBS-1:0] err_busy;
  int unsigned lost_events;

  nv_axi u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_m_axi_awvalid(awvalid),
      .i_m_axi_awready(awready),
      .o_m_axi_awid(awid),
      .o_m_axi_awaddr(awaddr),
      .o_m_axi_awlen(awlen),
      .o_m_axi_awsize(awsize),
      .o_m_axi_awburst(awburst),
      .o_m_axi_awcache(awcache),
      .o_m_axi_awprot(awprot),
      .o_m_axi_wvalid(wvalid),
      .i_m_axi_wready(wready),
      .o_m_axi_wdata(wdata),
      .o_m_axi_wstrb(wstrb),
      .o_m_axi_wlast(wlast),
      .i_m_axi_bvalid(bvalid),
      .o_m_axi_bready(bready),
      .i_m_axi_bid(bid),
      .i_m_axi_bresp(bresp),
      .o_m_axi_arvalid(arvalid),
      .i_m_axi_arready(arready),
      .o_m_axi_arid(arid),
      .o_m_axi_araddr(araddr),
      .o_m_axi_arlen(arlen),
      .o_m_axi_arsize(arsize),
      .o_m_axi_arburst(arburst),
      .o_m_axi_arcache(arcache),
      .o_m_axi_arprot(arprot),
      .i_m_axi_rvalid(rvalid),
      .o_m_axi_rready(rready),
      .i_m_axi_rid(rid),
      .i_m_axi_rdata(rdata),
      .i_m_axi_rresp(rresp),
      .i_m_axi_rlast(rlast),
      .i_bs_rd_req_valid(rd_req_valid[0]),
      .o_bs_rd_req_ready(rd_req_ready[0]),
      .i_bs_rd_req(rd_req[0]),
      .o_bs_rd_data_valid(rd_data_valid[0]),
      .o_bs_rd_data(rd_data[0]),
      .i_desc_rd_req_valid(rd_req_valid[1]),
      .o_desc_rd_req_ready(rd_req_ready[1]),
      .i_desc_rd_req(rd_req[1]),
      .o_desc_rd_data_valid(rd_data_valid[1]),
      .o_desc_rd_data(rd_data[1]),
      .i_ps_rd_req_valid(rd_req_valid[2]),
      .o_ps_rd_req_ready(rd_req_ready[2]),
      .i_ps_rd_req(rd_req[2]),
      .o_ps_rd_data_valid(rd_data_valid[2]),
      .o_ps_rd_data(rd_data[2]),
      .i_mf_rd_req_valid(rd_req_valid[3]),
      .o_mf_rd_req_ready(rd_req_ready[3]),
      .i_mf_rd_req(rd_req[3]),
      .o_mf_rd_data_valid(rd_data_valid[3]),
      .o_mf_rd_data(rd_data[3]),
      .i_ref_rd_req_valid(rd_req_valid[4]),
      .o_ref_rd_req_ready(rd_req_ready[4]),
      .i_ref_rd_req(rd_req[4]),
      .o_ref_rd_data_valid(rd_data_valid[4]),
      .o_ref_rd_data(rd_data[4]),
      .i_pic_wr_req_valid(wr_req_valid[0]),
      .o_pic_wr_req_ready(wr_req_ready[0]),
      .i_pic_wr_req(wr_req[0]),
      .i_pic_wr_data_valid(wr_data_valid[0]),
      .o_pic_wr_data_ready(wr_data_ready[0]),
      .i_pic_wr_data(wr_data[0]),
      .o_pic_wr_rsp_valid(wr_rsp_valid[0]),
      .o_pic_wr_rsp(wr_rsp[0]),
      .i_mfw_wr_req_valid(wr_req_valid[1]),
      .o_mfw_wr_req_ready(wr_req_ready[1]),
      .i_mfw_wr_req(wr_req[1]),
      .i_mfw_wr_data_valid(wr_data_valid[1]),
      .o_mfw_wr_data_ready(wr_data_ready[1]),
      .i_mfw_wr_data(wr_data[1]),
      .o_mfw_wr_rsp_valid(wr_rsp_valid[1]),
      .o_mfw_wr_rsp(wr_rsp[1]),
      .i_psw_wr_req_valid(wr_req_valid[2]),
      .o_psw_wr_req_ready(wr_req_ready[2]),
      .i_psw_wr_req(wr_req[2]),
      .i_psw_wr_data_valid(wr_data_valid[2]),
      .o_psw_wr_data_ready(wr_data_ready[2]),
      .i_psw_wr_data(wr_data[2]),
      .o_psw_wr_rsp_valid(wr_rsp_valid[2]),
      .o_psw_wr_rsp(wr_rsp[2]),
      .i_bounds_valid(bounds_valid),
      .i_bounds(bounds),
      .i_bounds_job(bounds_job),
      .o_err_valid(err_valid),
      .o_err(err),
      .o_err_lost(err_lost),
      .o_err_lost_job(err_lost_job),
      .o_err_busy(err_busy)
  );

  // helpers
  function automatic logic [255:0] read_pattern(input logic [39:0] addr);
    logic [255:0] v;
    for (int i = 0; i < 8; i++) begin
      v[32*i+:32] = 32'(addr) * 32'h9E37_79B1 ^ 32'(i * 32'h0101_0101) ^ 32'(addr >> 32);
    end
    return v;
  endfunction

  // one 4 KB page in every 64 KB answers with an error in the error tests
  function automatic logic [1:0] slave_resp(input logic [39:0] addr);
    if (error_rate != 0 && addr[15:12] == 4'hF) begin
      return addr[16] ? 2'b11 : 2'b10;
    end
    return 2'b00;
  endfunction

  function automatic int unsigned id_limit(input logic [3:0] id);
    case (id)
      4'd0:    return CREDITS_BITSTREAM;
      4'd1:    return CREDITS_CONTROL;
      4'd2:    return CREDITS_MOTION;
      default: return CREDITS_PER_REF;
    endcase
  endfunction

  function automatic logic [3:0] port_read_id(input int p, input logic [2:0] sub_id);
    case (p)
      0:       return RID_BITSTREAM;
      1, 2:    return RID_CONTROL;
      3:       return RID_MOTION;
      default: return RID_REF_BASE + 4'(sub_id);
    endcase
  endfunction

  task automatic check(input logic ok, input string msg);
    if (!ok) fail(msg);
  endtask

  task automatic fail(input string msg);
    failures++;
    $error("%0d: %s", cycle, msg);
  endtask

  // read requesters and scoreboard
  typedef struct {
    logic [255:0] data;
    logic         last;
    logic         error;
  } beat_t;

  beat_t expect_q[RD_QUEUES][$];
  int unsigned reads_issued[RD_PORTS];
  int unsigned beats_checked;
  int unsigned read_error_bursts;
  int unsigned port_error_bursts[RD_PORTS];

  typedef struct {
    logic [1:0] kind;
    logic [2:0] port;
    job_t       job;
  } event_t;
  event_t event_q [$];
  event_t raised_q[$];

  function automatic mem_rd_req_t random_read(input int p);
    mem_rd_req_t r;
    logic [39:0] addr;
    int len;
    addr = {4'h0, 36'($urandom()) & 36'hF_FFFF_FFE0};
    if (p == 0) addr[39:36] = 4'h1;
    len = $urandom_range(0, 15);
    if (int'(addr[11:5]) + len > 127) len = 127 - int'(addr[11:5]);
    // every eighth read of a port lands on a failing page in the error tests, so every port meets errors
    // whatever the seed gives
    if (error_rate != 0 && reads_issued[p] % 8 == 0) addr[15:12] = 4'hF;
    // single failing beats on the ports whose errors nv_axi records
    if (test == "event_storm" && (p == 2 || p == 3)) begin
      addr[15:12] = 4'hF;
      len         = 0;
    end
    r.job    = job_t'($urandom_range(0, 15));
    r.sub_id = p == 4 ? 3'($urandom_range(0, 7)) : 3'd0;
    r.addr   = addr;
    r.len    = 4'(len);
    return r;
  endfunction

  task automatic expect_read(input int p, input mem_rd_req_t r);
    logic any_error;
    any_error = 1'b0;
    for (int i = 0; i <= int'(r.len); i++) begin
      beat_t b;
      logic [39:0] a;
      a = r.addr + 40'(32 * i);
      b.error = slave_resp(r.addr) != 2'b00;
      b.data = b.error ? '0 : read_pattern(a);
      b.last = i == int'(r.len);
      any_error |= b.error;
      expect_q[p*8+int'(r.sub_id)].push_back(b);
    end
    // bitstream, descriptor and reference errors are recorded by their requesters, so none may come from here
    if (any_error) begin
      if (p == 2 || p == 3) begin
        event_t e;
        e.kind = 2'd0;
        e.port = 3'(p);
        e.job  = r.job;
        event_q.push_back(e);
      end
      read_error_bursts++;
      port_error_bursts[p]++;
    end
  endtask

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_rd_requester
    always @(posedge clk) begin
      if (!rst_n) begin
        rd_req_valid[p] <= 1'b0;
      end else begin
        if (rd_req_valid[p] && rd_req_ready[p]) begin
          expect_read(p, rd_req[p]);
          reads_issued[p]++;
        end
        if (!rd_req_valid[p] || rd_req_ready[p]) begin
          if (traffic_on && $urandom_range(0, 99) < 40) begin
            rd_req_valid[p] <= 1'b1;
            rd_req[p]       <= random_read(p);
          end else begin
            rd_req_valid[p] <= 1'b0;
          end
        end
      end
    end

    // data arrives in order per port and per reference sub_id
    always @(posedge clk) begin
      if (rst_n && rd_data_valid[p]) begin
        int q;
        q = p * 8 + int'(rd_data[p].sub_id);
        if (p != 4 && rd_data[p].sub_id != 0) begin
          fail($sformatf("port %0d: sub_id %0d", p, rd_data[p].sub_id));
        end else if (expect_q[q].size() == 0) begin
          fail($sformatf("port %0d sub %0d: unexpected read beat", p, rd_data[p].sub_id));
        end else begin
          beat_t b;
          b = expect_q[q].pop_front();
          if (b.data !== rd_data[p].data || b.last !== rd_data[p].last || b.error !== rd_data[p].error) begin
            fail($sformatf(
                 "port %0d sub %0d: read beat mismatch (last %0b/%0b error %0b/%0b)",
                 p,
                 rd_data[p].sub_id,
                 rd_data[p].last,
                 b.last,
                 rd_data[p].error,
                 b.error
                 ));
          end
          beats_checked++;
        end
      end
    end
  end

  // memory model: reads
  typedef struct {
    logic [39:0]     addr;
    int              len;
    int              beat;
    longint unsigned ready_at;
  } rd_burst_t;

  rd_burst_t rd_pending[16][$];
  logic rvalid_next_taken = 1'b0;
  int unsigned outstanding[16];
  int unsigned max_outstanding[16];

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      for (int i = 0; i < 16; i++) begin
        rd_pending[i].delete();
        outstanding[i] = 0;
      end
    end else begin
      if (arvalid && arready) begin
        rd_burst_t b;
        if (arsize != 3'd5 || arburst != 2'b01) fail("AR: size or burst");
        if (int'(araddr[11:5]) + int'(arlen) > 127) fail("AR: 4 KB crossing");
        if (arlen > 8'd15) fail("AR: burst too long");
        if (!(arid <= 4'd2 || arid >= 4'd8)) fail($sformatf("AR: bad ID %0d", arid));
        outstanding[arid]++;
        if (outstanding[arid] > max_outstanding[arid]) max_outstanding[arid] = outstanding[arid];
        if (outstanding[arid] > id_limit(arid))
          fail($sformatf("AR: ID %0d over its credits", arid));
        b.addr     = araddr;
        b.len      = int'(arlen);
        b.beat     = 0;
        b.ready_at = cycle + longint'($urandom_range(10, 120));
        rd_pending[arid].push_back(b);
      end
      arready <= $urandom_range(0, 99) >= backpressure;

      if (rvalid && !rready) fail("RREADY low while RVALID");
      rvalid <= 1'b0;
      if ($urandom_range(0, 99) >= backpressure / 2) begin
        int start;
        start = $urandom_range(0, 15);
        for (int k = 0; k < 16; k++) begin
          int id;
          id = (start + k) % 16;
          if (!rvalid_next_taken && rd_pending[id].size() != 0 && rd_pending[id][0].ready_at <= cycle) begin
            logic [39:0] a;
            rvalid_next_taken = 1'b1;
            a = rd_pending[id][0].addr + 40'(32 * rd_pending[id][0].beat);
            rvalid <= 1'b1;
            rid <= 4'(id);
            rresp <= slave_resp(rd_pending[id][0].addr);
            rdata <= slave_resp(
                rd_pending[id][0].addr
            ) != 2'b00 ? {8{32'hDEAD_BEEF}} : read_pattern(
                a
            );
            rlast <= rd_pending[id][0].beat == rd_pending[id][0].len;
            if (rd_pending[id][0].beat == rd_pending[id][0].len) begin
              void'(rd_pending[id].pop_front());
              outstanding[id]--;
            end else begin
              rd_pending[id][0].beat++;
            end
          end
        end
        rvalid_next_taken = 1'b0;
      end
    end
  end


  // job windows
  job_bounds_t job_bounds[16];

  function automatic logic [39:0] job_base(input int port, input int job);
    return WR_REGION[port] + JOB_SPAN * 40'(job);
  endfunction

  function automatic logic in_window(input int port, input job_t job, input logic [39:0] addr);
    job_bounds_t b;
    logic [39:0] e;
    b = job_bounds[job];
    e = addr + 40'd32;
    case (port)
      0:
      return (addr >= b.luma_lo && e <= b.luma_hi) || (addr >= b.chroma_lo && e <= b.chroma_hi)
          || (addr >= b.ref_lo && e <= b.ref_hi);
      1: return addr >= b.mf_lo && e <= b.mf_hi;
      default: return addr >= b.context_lo && e <= b.context_hi;
    endcase
  endfunction

  task automatic load_bounds();
    for (int j = 0; j < 16; j++) begin
      job_bounds_t b;
      b.luma_lo     = job_base(0, j) + 40'h100;
      b.luma_hi     = job_base(0, j) + 40'h6000 + 40'(32 * $urandom_range(0, 64));
      b.chroma_lo   = job_base(0, j) + 40'h8000;
      b.chroma_hi   = job_base(0, j) + 40'hB000 + 40'(32 * $urandom_range(0, 64));
      b.ref_lo      = job_base(0, j) + 40'hC000;
      b.ref_hi      = job_base(0, j) + 40'hE000 + 40'(32 * $urandom_range(0, 64));
      b.mf_lo       = job_base(1, j) + 40'h200;
      b.mf_hi       = job_base(1, j) + 40'h4000 + 40'(32 * $urandom_range(0, 64));
      b.context_lo  = job_base(2, j);
      b.context_hi  = job_base(2, j) + 40'h8000;
      job_bounds[j] = b;
      @(posedge clk);
      bounds_valid <= 1'b1;
      bounds       <= b;
      bounds_job   <= job_t'(j);
    end
    @(posedge clk);
    bounds_valid <= 1'b0;
  endtask

  // write requesters
  typedef struct {
    mem_wr_req_t  req;
    mem_wr_data_t beats[16];
    logic         dropped;
    logic         error;
  } wr_burst_t;

  wr_burst_t planned[WR_PORTS][$];
  int unsigned req_index[WR_PORTS];
  int unsigned data_index[WR_PORTS];
  int unsigned beat_index[WR_PORTS];
  int unsigned beats_pushed[WR_PORTS];
  int unsigned aw_seen[WR_PORTS];
  int unsigned rsp_seen[WR_PORTS];
  int unsigned dropped_bursts;
  int unsigned write_error_bursts;
  logic [7:0] expected_mem[logic [39:0]];
  logic [7:0] slave_mem[logic [39:0]];

  function automatic wr_burst_t plan_write(input int p);
    wr_burst_t w;
    logic [39:0] addr;
    int len;
    job_t job;
    job = job_t'($urandom_range(0, 15));
    case (p)
      0: begin
        case ($urandom_range(
            0, 2
        ))
          0:       addr = job_bounds[job].luma_lo;
          1:       addr = job_bounds[job].chroma_lo;
          default: addr = job_bounds[job].ref_lo;
        endcase
      end
      1:       addr = job_bounds[job].mf_lo;
      default: addr = job_bounds[job].context_lo;
    endcase
    addr = addr + 40'(32 * $urandom_range(0, 300));
    if ($urandom_range(0, 99) < drop_rate) begin
      addr = job_base(p, int'(job)) + 40'(32 * $urandom_range(0, 2047));
    end
    len = $urandom_range(0, 15);
    if (int'(addr[11:5]) + len > 127) len = 127 - int'(addr[11:5]);
    // single beats outside every window and on a failing page: a drop and an error response each
    if (test == "event_storm") begin
      addr = job_base(p, int'(job)) + 40'hF000 + 40'(32 * $urandom_range(0, 127));
      len  = 0;
    end
    w.req.job  = job;
    w.req.addr = addr;
    w.req.len  = 4'(len);
    w.dropped  = 1'b0;
    w.error    = slave_resp(addr) != 2'b00;
    for (int i = 0; i <= len; i++) begin
      logic [39:0] a;
      a = addr + 40'(32 * i);
      w.beats[i].data = {
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      };
      w.beats[i].strb = $urandom_range(0, 3) == 0 ? {$urandom()} : '1;
      w.beats[i].last = i == len;
      if (!in_window(p, job, a)) begin
        w.dropped = 1'b1;
      end else begin
        for (int k = 0; k < 32; k++) begin
          if (w.beats[i].strb[k]) expected_mem[a+40'(k)] = w.beats[i].data[8*k+:8];
        end
      end
    end
    return w;
  endfunction

  for (genvar p = 0; p < WR_PORTS; p++) begin : g_wr_requester
    always @(posedge clk) begin
      if (!rst_n) begin
        wr_req_valid[p]  <= 1'b0;
        wr_data_valid[p] <= 1'b0;
      end else begin
        if (traffic_on && planned[p].size() < req_index[p] + 8 && $urandom_range(0, 99) < 30) begin
          planned[p].push_back(plan_write(p));
        end
        // requests
        if (wr_req_valid[p] && wr_req_ready[p]) begin
          req_index[p]++;
        end
        if ((!wr_req_valid[p] || wr_req_ready[p]) && req_index[p] + (wr_req_valid[p] && wr_req_ready[p] ? 0 : 0) < planned[p].size()
            && $urandom_range(
                0, 99
            ) < 50) begin
          wr_req_valid[p] <= 1'b1;
          wr_req[p]       <= planned[p][req_index[p]].req;
        end else if (!wr_req_valid[p] || wr_req_ready[p]) begin
          wr_req_valid[p] <= 1'b0;
        end
        // data beats, free to run ahead of or behind the requests
        if (wr_data_valid[p] && wr_data_ready[p]) begin
          beats_pushed[p]++;
          if (wr_data[p].last) begin
            data_index[p]++;
            beat_index[p] = 0;
          end else begin
            beat_index[p]++;
          end
        end
        if ((!wr_data_valid[p] || wr_data_ready[p]) && data_index[p] < planned[p].size() && $urandom_range(
                0, 99
            ) < 70) begin
          wr_data_valid[p] <= 1'b1;
          wr_data[p]       <= planned[p][data_index[p]].beats[beat_index[p]];
        end else if (!wr_data_valid[p] || wr_data_ready[p]) begin
          wr_data_valid[p] <= 1'b0;
        end
        // responses in request order
        if (wr_rsp_valid[p]) begin
          if (rsp_seen[p] >= req_index[p]) begin
            fail($sformatf("write port %0d: response without request", p));
          end else begin
            wr_burst_t w;
            w = planned[p][rsp_seen[p]];
            if (wr_rsp[p].dropped !== w.dropped || wr_rsp[p].error !== w.error) begin
              fail($sformatf(
                   "write port %0d burst %0d: response dropped %0b/%0b error %0b/%0b",
                   p,
                   rsp_seen[p],
                   wr_rsp[p].dropped,
                   w.dropped,
                   wr_rsp[p].error,
                   w.error
                   ));
            end
            if (w.dropped) begin
              event_t e;
              e.kind = 2'd2;
              e.port = 3'(5 + p);
              e.job  = w.req.job;
              event_q.push_back(e);
              dropped_bursts++;
            end
            if (w.error) begin
              event_t e;
              e.kind = 2'd1;
              e.port = 3'(5 + p);
              e.job  = w.req.job;
              event_q.push_back(e);
              write_error_bursts++;
            end
          end
          rsp_seen[p]++;
        end
      end
    end
  end

  // memory model: writes
  typedef struct {
    logic [3:0]  id;
    logic [39:0] addr;
    int          len;
  } aw_t;
  aw_t aw_q[$];
  mem_wr_data_t w_q[$];
  typedef struct {
    logic [3:0] id;
    logic [1:0] resp;
    longint unsigned ready_at;
  } b_t;
  b_t b_q[$];

  function automatic int wr_port_of(input logic [3:0] id);
    return int'(id);
  endfunction

  function automatic int unsigned burst_end_beats(input int p, input int unsigned k);
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i <= k; i++) n += int'(planned[p][i].req.len) + 1;
    return n;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      aw_q.delete();
      w_q.delete();
      b_q.delete();
    end else begin
      if (awvalid && awready) begin
        aw_t a;
        int  p;
        if (awsize != 3'd5 || awburst != 2'b01) fail("AW: size or burst");
        if (int'(awaddr[11:5]) + int'(awlen) > 127) fail("AW: 4 KB crossing");
        if (awid > 4'd2) fail($sformatf("AW: bad ID %0d", awid));
        p = wr_port_of(awid);
        if (p < WR_PORTS) begin
          if (aw_seen[p] >= planned[p].size() || planned[p][aw_seen[p]].req.addr != awaddr) begin
            fail($sformatf("AW: port %0d burst %0d out of order", p, aw_seen[p]));
          end else if (beats_pushed[p] < burst_end_beats(p, aw_seen[p])) begin
            fail($sformatf(
                 "AW: port %0d burst %0d issued before its data was buffered", p, aw_seen[p]));
          end
          aw_seen[p]++;
        end
        a.id   = awid;
        a.addr = awaddr;
        a.len  = int'(awlen);
        aw_q.push_back(a);
      end
      if (wvalid && wready) begin
        mem_wr_data_t d;
        d.data = wdata;
        d.strb = wstrb;
        d.last = wlast;
        w_q.push_back(d);
      end
      awready <= $urandom_range(0, 99) >= backpressure;
      wready  <= $urandom_range(0, 99) >= backpressure;

      // a burst is applied once its address and all of its beats have arrived
      if (aw_q.size() != 0 && w_q.size() > aw_q[0].len) begin
        aw_t a;
        b_t  b;
        a = aw_q.pop_front();
        for (int i = 0; i <= a.len; i++) begin
          mem_wr_data_t d;
          d = w_q.pop_front();
          if (d.last !== (i == a.len)) fail("W: WLAST misplaced");
          if (slave_resp(a.addr) == 2'b00) begin
            for (int k = 0; k < 32; k++) begin
              if (d.strb[k]) slave_mem[a.addr+40'(32*i+k)] = d.data[8*k+:8];
            end
          end
        end
        b.id       = a.id;
        b.resp     = slave_resp(a.addr);
        b.ready_at = cycle + longint'($urandom_range(5, 60));
        b_q.push_back(b);
      end

      if (bvalid && !bready) fail("BREADY low while BVALID");
      bvalid <= 1'b0;
      if (b_q.size() != 0 && b_q[0].ready_at <= cycle && $urandom_range(
              0, 99
          ) >= backpressure) begin
        b_t b;
        b = b_q.pop_front();
        bvalid <= 1'b1;
        bid    <= b.id;
        bresp  <= b.resp;
      end
    end
  end

  // error events
  // a dropped burst's event may come before its response, so events are matched at the end
  // queues of nv_axi's events in order: read responses, dropped writes, write responses
  localparam logic [1:0] LOST_KIND[AXI_ERR_QUEUES] = '{2'd0, 2'd2, 2'd1};
  event_t lost_q[$];

  always @(posedge clk) begin
    if (rst_n) begin
      lost_events += $countones(err_lost);
      for (int q = 0; q < AXI_ERR_QUEUES; q++) begin
        if (err_lost[q]) begin
          event_t e;
          e.kind = LOST_KIND[q];
          e.port = '0;
          e.job  = err_lost_job[q];
          lost_q.push_back(e);
          if (!err_busy[e.job]) fail($sformatf("job %0d not flagged busy with a lost event", e.job));
        end
      end
      if (err_valid && !err_busy[err.job]) fail($sformatf("job %0d not flagged busy with its event", err.job));
    end
  end

  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      event_t e;
      if (err.err_class != ERR_BUS) fail("event class is not BUS");
      e.kind = err.detail[3:2];
      e.port = err.detail[6:4];
      e.job  = err.job;
      raised_q.push_back(e);
    end
  end

  task automatic match_events();
    while (raised_q.size() != 0) begin
      event_t e;
      int found;
      e = raised_q.pop_front();
      found = -1;
      for (int i = 0; i < event_q.size(); i++) begin
        if (found < 0 && event_q[i].kind == e.kind && event_q[i].port == e.port && event_q[i].job == e.job) begin
          found = i;
        end
      end
      if (found < 0) begin
        fail($sformatf("unexpected BUS event kind %0d port %0d job %0d", e.kind, e.port, e.job));
      end else begin
        event_q.delete(found);
      end
    end
  endtask

  // reset checks: no valid or ready output while reset is held
  int unsigned reset_edges = 0;
  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (!rst_n && reset_edges >= 1) begin
      if (awvalid || wvalid || arvalid || rready || bready || rd_req_ready != '0 || wr_req_ready != '0
          || wr_data_ready != '0 || rd_data_valid != '0 || wr_rsp_valid != '0 || err_valid) begin
        fail("a valid or ready output is high during reset");
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $error("cycle watchdog expired");
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic clear_models();
    for (int q = 0; q < RD_QUEUES; q++) expect_q[q].delete();
    for (int p = 0; p < WR_PORTS; p++) begin
      planned[p].delete();
      req_index[p]    = 0;
      data_index[p]   = 0;
      beat_index[p]   = 0;
      beats_pushed[p] = 0;
      aw_seen[p]      = 0;
      rsp_seen[p]     = 0;
    end
    event_q.delete();
    raised_q.delete();
    lost_q.delete();
    lost_events = 0;
    expected_mem.delete();
    slave_mem.delete();
  endtask

  task automatic drain();
    int idle;
    traffic_on = 1'b0;
    idle = 0;
    while (idle < 400) begin
      logic busy;
      @(posedge clk);
      busy = 1'b0;
      for (int q = 0; q < RD_QUEUES; q++) busy |= expect_q[q].size() != 0;
      for (int p = 0; p < WR_PORTS; p++) busy |= rsp_seen[p] != planned[p].size();
      idle = busy ? 0 : idle + 1;
    end
  endtask

  // one burst planned by the test instead of the random requester
  task automatic plan_directed(input int p, input job_t job, input logic [39:0] addr,
                               input int len);
    wr_burst_t w;
    w.req.job  = job;
    w.req.addr = addr;
    w.req.len  = 4'(len);
    w.dropped  = 1'b0;
    w.error    = slave_resp(addr) != 2'b00;
    for (int i = 0; i <= len; i++) begin
      logic [39:0] a;
      a = addr + 40'(32 * i);
      w.beats[i].data = {8{$urandom()}};
      w.beats[i].strb = '1;
      w.beats[i].last = i == len;
      if (!in_window(p, job, a)) begin
        w.dropped = 1'b1;
      end else begin
        for (int k = 0; k < 32; k++) expected_mem[a+40'(k)] = w.beats[i].data[8*k+:8];
      end
    end
    planned[p].push_back(w);
  endtask

  // edges of the reference copy: the last beat inside it passes, the first beat past it is dropped
  task automatic ref_edges();
    int unsigned raised_before;
    int unsigned dropped_before;
    for (int j = 0; j < 16; j += 5) begin
      job_bounds_t b;
      b = job_bounds[j];
      if (slave_resp(b.ref_hi - 40'd32) != 2'b00 || slave_resp(b.ref_hi) != 2'b00) continue;
      raised_before  = raised_q.size();
      dropped_before = dropped_bursts;
      if ((b.ref_hi - 40'd64) % 4096 == 40'hFE0) plan_directed(0, job_t'(j), b.ref_hi - 40'd32, 0);
      else plan_directed(0, job_t'(j), b.ref_hi - 40'd64, 1);
      drain();
      check(!planned[0][planned[0].size()-1].dropped, "the test planned a drop inside the copy");
      check(raised_q.size() == raised_before, $sformatf(
            "job %0d: BUS record for a write inside the reference copy", j));
      plan_directed(0, job_t'(j), b.ref_hi, 0);
      drain();
      check(planned[0][planned[0].size()-1].dropped, "the test planned no drop past the copy");
      check(raised_q.size() == raised_before + 1 && dropped_bursts == dropped_before + 1, $sformatf(
            "job %0d: %0d BUS records for one beat past the reference copy",
            j,
            raised_q.size() - raised_before
            ));
      plan_directed(0, job_t'(j), b.ref_lo - 40'd32, 0);
      drain();
      check(raised_q.size() == raised_before + 2, $sformatf(
            "job %0d: no BUS record for a beat below the reference copy", j));
      plan_directed(0, job_t'(j), b.ref_lo, 0);
      drain();
      check(raised_q.size() == raised_before + 2, $sformatf(
            "job %0d: BUS record for the first beat of the reference copy", j));
    end
  endtask

  // bounds loaded for a job while its bursts pass the first write stage: every beat takes the loaded window
  // through the forwarding path, not the stale word of the bounds RAM
  int unsigned forwarded_beats;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_wr.s0_fire && u_dut.u_wr.bounds_collide) forwarded_beats++;
  end

  task automatic bounds_forward();
    for (int j = 2; j < 16; j += 5) begin
      job_bounds_t previous;
      job_bounds_t moved;
      logic [39:0] target;
      int unsigned forwarded_before;
      int len;
      previous         = job_bounds[j];
      moved            = previous;
      moved.luma_lo    = previous.luma_lo + 40'h1000;
      moved.luma_hi    = previous.luma_hi + 40'h1000;
      job_bounds[j]    = moved;
      forwarded_before = forwarded_beats;
      @(posedge clk);
      bounds_valid <= 1'b1;
      bounds_job   <= job_t'(j);
      bounds       <= moved;
      @(posedge clk);
      // inside the moved window only, then inside the previous window only
      target = moved.luma_hi - 40'd64;
      len    = target[11:5] == 7'h7F ? 0 : 1;
      plan_directed(0, job_t'(j), target, len);
      plan_directed(0, job_t'(j), previous.luma_lo, 0);
      drain();
      bounds_valid <= 1'b0;
      check(!planned[0][planned[0].size()-2].dropped && planned[0][planned[0].size()-1].dropped,
            "the test planned its bursts on the wrong side of the moved window");
      check(forwarded_beats >= forwarded_before + 2 + len, $sformatf(
            "job %0d: %0d beats took the forwarded bounds", j, forwarded_beats - forwarded_before));
    end
  endtask

  task automatic check_final();
    for (int q = 0; q < RD_QUEUES; q++) begin
      if (expect_q[q].size() != 0)
        fail($sformatf("read queue %0d: %0d beats never arrived", q, expect_q[q].size()));
    end
    for (int p = 0; p < WR_PORTS; p++) begin
      if (rsp_seen[p] != planned[p].size())
        fail($sformatf("write port %0d: %0d of %0d responses", p, rsp_seen[p], planned[p].size()));
    end
    match_events();
    // an event nv_axi could not queue must be counted as lost, and the storm must lose some
    if (event_q.size() != lost_events) begin
      fail($sformatf("%0d BUS events never raised, %0d counted as lost", event_q.size(), lost_events
           ));
    end
    // each lost event names the job and kind of one that was never raised
    foreach (lost_q[k]) begin
      int found;
      found = -1;
      for (int i = 0; i < event_q.size(); i++) begin
        if (found < 0 && event_q[i].kind == lost_q[k].kind && event_q[i].job == lost_q[k].job) found = i;
      end
      if (found < 0) begin
        fail($sformatf("lost event kind %0d job %0d was raised or never expected", lost_q[k].kind, lost_q[k].job));
      end else begin
        event_q.delete(found);
      end
    end
    if (err_busy != '0) fail("jobs still flagged busy after the traffic drained");
    if (test == "event_storm" && lost_events == 0) fail("the storm lost no event");
    // the ports whose events are left to their requesters, and those that keep theirs, must each have met errors
    if (error_rate != 0) begin
      foreach (port_error_bursts[p]) begin
        if ((p == 0 || p == 1 || p == 4) && port_error_bursts[p] == 0)
          fail($sformatf("read port %0d: no burst met an error", p));
      end
      if (port_error_bursts[2] + port_error_bursts[3] == 0) fail("no ps or mf burst met an error");
    end
    foreach (expected_mem[a]) begin
      if (!slave_mem.exists(a) || slave_mem[a] !== expected_mem[a]) begin
        fail($sformatf("memory byte %010h differs", a));
        break;
      end
    end
    foreach (slave_mem[a]) begin
      if (!expected_mem.exists(a)) begin
        fail($sformatf("memory byte %010h written outside the windows", a));
        break;
      end
    end
    for (int id = 0; id < 16; id++) begin
      if (outstanding[id] != 0)
        fail($sformatf("ID %0d: %0d reads still outstanding", id, outstanding[id]));
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "basic";
    backpressure    = 20;
    error_rate      = 0;
    drop_rate       = 0;
    traffic_cycles  = 20000;
    watchdog_cycles = 200000;
    case (test)
      "errors": begin
        error_rate = 1;
        drop_rate  = 25;
      end
      "bounds": drop_rate = 40;
      "heavy_backpressure": backpressure = 60;
      "event_storm": begin
        backpressure = 0;
        error_rate   = 1;
      end
      "reset": begin
        error_rate = 1;
        drop_rate  = 20;
      end
      default: ;
    endcase
    cycle           = 0;
    failures        = 0;
    forwarded_beats = 0;
    lost_events     = 0;
    traffic_on      = 1'b0;
    bounds_valid    = 1'b0;
    clear_models();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    load_bounds();
    traffic_on = 1'b1;

    if (test == "reset") begin
      for (int round = 0; round < 3; round++) begin
        repeat ($urandom_range(2000, 5000)) @(posedge clk);
        rst_n <= 1'b0;
        repeat (6) @(posedge clk);
        clear_models();
        // no burst is planned until every job's bounds are loaded again, as a job's bounds come before its traffic
        traffic_on = 1'b0;
        rst_n <= 1'b1;
        // first cycle after reset: every request port must take a request
        @(negedge clk);
        if (rd_req_ready != '1 || wr_req_ready != '1 || wr_data_ready != '1) begin
          fail("a requester port is not ready in the first cycle after reset");
        end
        load_bounds();
        traffic_on = 1'b1;
      end
    end

    repeat (traffic_cycles) @(posedge clk);
    drain();
    if (test == "ref_edges") ref_edges();
    if (test == "bounds_forward") bounds_forward();
    check_final();

    $display(
        "reads %0d/%0d/%0d/%0d/%0d beats %0d read-error bursts %0d dropped %0d write-errors %0d",
        reads_issued[0], reads_issued[1], reads_issued[2], reads_issued[3], reads_issued[4],
        beats_checked, read_error_bursts, dropped_bursts, write_error_bursts);
    $display("BUS events counted as lost in nv_axi: %0d", lost_events);
    $display("max outstanding ID0 %0d ID1 %0d ID2 %0d ID8 %0d", max_outstanding[0],
             max_outstanding[1], max_outstanding[2], max_outstanding[8]);
    if (beats_checked == 0 || rsp_seen[0] == 0) fail("no traffic was checked");
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
