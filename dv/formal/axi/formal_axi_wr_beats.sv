module formal_axi_wr_beats (
  input logic                           i_clk,
  input logic [2:0]                     i_burst_valid,
  input nv_axi_pkg::mem_wr_req_t [2:0]  i_burst,
  input logic [2:0]                     i_strobes,
  input logic                           i_bounds_valid,
  input nv_axi_pkg::job_bounds_t        i_bounds,
  input nv_pkg::job_t                   i_bounds_job,
  input logic                           i_m_axi_awready,
  input logic                           i_m_axi_wready
);
  import nv_axi_pkg::*;

  localparam int unsigned PORTS = 3;
  localparam int unsigned JOBS  = 2;
  localparam int unsigned SENT  = 8;

  logic rst_n;
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end
  assign rst_n = !init_r;

  logic    awvalid;
  axi_ax_t aw;
  logic    wvalid;
  axi_w_t  w;
  logic    aw_fire;
  logic    w_fire;

  assign aw_fire = awvalid && i_m_axi_awready;
  assign w_fire  = wvalid && i_m_axi_wready;

  // windows of each job slot, loaded once and before the slot's first burst, in the low 16 KB
  job_bounds_t     bounds;
  job_bounds_t     window_r[JOBS];
  logic [JOBS-1:0] loaded_r;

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
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      loaded_r <= '0;
    end else if (i_bounds_valid) begin
      loaded_r[i_bounds_job[0]] <= 1'b1;
      window_r[i_bounds_job[0]] <= bounds;
    end
  end

  // the ports are replaced by ones that offer their request as a burst at once (formal_axi_wport); a burst is
  // aligned, of 1 to 4 beats inside a 4 KB page, for a job whose windows are loaded, and job 0 writes below 8 KB
  // and job 1 from 8 to 16 KB, so that the address names the job
  nv_axi_pkg::mem_wr_req_t [2:0] burst;
  nv_axi_pkg::mem_wr_data_t [2:0] beat;

  always_comb begin
    assume (!i_bounds_valid || (i_bounds_job < nv_pkg::job_t'(JOBS) && !loaded_r[i_bounds_job[0]]));
    for (int p = 0; p < PORTS; p++) begin
      burst[p]      = i_burst[p];
      burst[p].addr = 40'(i_burst[p].addr[13:0]);
      beat[p]       = '0;
      beat[p].strb  = {AXI_STRB_W{i_strobes[p]}};
      assume (!i_burst_valid[p]
              || (burst[p].job[3:1] == '0 && loaded_r[burst[p].job[0]] && burst[p].addr[13] == burst[p].job[0]
                  && burst[p].addr[4:0] == '0 && burst[p].len < 4'd4
                  && 8'(burst[p].addr[11:5]) + 8'(burst[p].len) < 8'd128));
    end
  end

  // bursts on the bus whose beats are not all sent: address, length, port and job (bit 13 of the address)
  axi_addr_t  sent_addr_r[SENT];
  logic [1:0] sent_len_r[SENT];
  logic [1:0] sent_port_r[SENT];
  logic [3:0] sent_count_r;
  logic [1:0] w_beat_r;
  logic [1:0] aw_port;

  assign aw_port = aw.id == WID_PICTURE ? 2'd0 : (aw.id == WID_MOTION ? 2'd1 : 2'd2);

  // the memory takes a beat only after its burst's address
  always_comb begin
    assume (!i_m_axi_wready || sent_count_r != '0);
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
          end
          count = count - 1'b1;
        end
      end
      if (aw_fire && count != 4'(SENT)) begin
        sent_addr_r[count[2:0]] <= aw.addr;
        sent_len_r[count[2:0]]  <= aw.len[1:0];
        sent_port_r[count[2:0]] <= aw_port;
        count = count + 1'b1;
      end
      sent_count_r <= count;
    end
  end

  // the beat on the bus and the windows it may fall in
  axi_addr_t   beat_lo;
  logic [40:0] beat_hi;
  job_bounds_t window;
  logic        in_window;

  assign beat_lo = sent_addr_r[0] + {w_beat_r, 5'd0};
  assign beat_hi = {1'b0, beat_lo} + 41'd32;
  assign window  = window_r[sent_addr_r[0][13]];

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

  // while every beat offered so far had all its strobes set, a beat inside its windows must keep them
  logic full_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      full_r <= 1'b1;
    end else if (i_strobes != '1) begin
      full_r <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_sent_bound: assert (sent_count_r != 4'(SENT));
    end
    if (rst_n && aw_fire) begin
      // a granted burst is aligned, inside its page and of at most four beats, as the port asked
      a_aw_form: assert (aw.addr[4:0] == '0 && aw.len < 8'd4 && aw.addr[AXI_ADDR_W-1:14] == '0);
    end
    if (rst_n && w_fire) begin
      // a beat outside the windows of its port and job changes no byte, one inside keeps its strobes, and WLAST
      // ends each burst
      a_bounds: assert (in_window || w.strb == '0);
      a_kept: assert (!in_window || !full_r || w.strb == '1);
      a_last: assert (w.last == (w_beat_r == sent_len_r[0]));
    end
  end

  // depth reached: a later beat of a burst outside its windows, and a second burst's beat
  logic second_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      second_r <= 1'b0;
    end else if (w_fire && w.last) begin
      second_r <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_later_beat_dropped: cover (w_fire && w_beat_r != '0 && !in_window);
      c_second_burst: cover (w_fire && second_r);
    end
  end

  nv_axi_wr #(
    .PORTS(PORTS),
    .BUFFER_DEPTH(4),
    .MAX_OUTSTANDING(2)
  ) u_wr (
    .i_clk(i_clk),
    .i_rst_n(rst_n),
    .i_req_valid(i_burst_valid),
    .o_req_ready(),
    .i_req(burst),
    .i_data_valid('0),
    .o_data_ready(),
    .i_data(beat),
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
    .i_m_axi_bvalid(1'b0),
    .o_m_axi_bready(),
    .i_m_axi_b('0),
    .o_drop_err_valid(),
    .o_drop_err(),
    .o_b_err_valid(),
    .o_b_err()
  );

endmodule
