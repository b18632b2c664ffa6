module nv_axi_wr_sva
  import nv_axi_pkg::*;
#(
  parameter int unsigned PORTS = 3
) (
  input logic                     i_clk,
  input logic                     i_rst_n,
  input logic [PORTS-1:0]         i_req_valid,
  input logic [PORTS-1:0]         o_req_ready,
  input mem_wr_req_t [PORTS-1:0]  i_req,
  input logic [PORTS-1:0]         i_data_valid,
  input logic [PORTS-1:0]         o_data_ready,
  input mem_wr_data_t [PORTS-1:0] i_data,
  input logic                     i_bounds_valid,
  input job_bounds_t              i_bounds,
  input nv_pkg::job_t             i_bounds_job,
  input logic                     grant_valid,
  input logic [$clog2(PORTS)-1:0] grant_port,
  input logic                     o_m_axi_awvalid,
  input logic                     i_m_axi_awready,
  input axi_ax_t                  o_m_axi_aw,
  input logic                     o_m_axi_wvalid,
  input logic                     i_m_axi_wready,
  input axi_w_t                   o_m_axi_w
);

  typedef struct packed {
    logic [1:0]   port;
    nv_pkg::job_t job;
    axi_addr_t    addr;
    logic [3:0]   len;
  } burst_t;

  function automatic logic fits(input axi_addr_t lo, input axi_addr_t hi, input axi_addr_t start);
    return start >= lo && {1'b0, start} + 41'd32 <= {1'b0, hi};
  endfunction

  // windows of each job slot as last loaded, requests per port, bursts granted and not yet on AW or W
  job_bounds_t window[nv_pkg::MAX_JOBS];
  mem_wr_req_t asked[PORTS][$];
  axi_strb_t   given[PORTS][$];
  burst_t      for_aw[$];
  burst_t      for_w[$];
  int unsigned beat;
  logic        order_ok;
  logic        aw_ok;
  logic        bounds_ok;
  logic        kept_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        asked[p].delete();
        given[p].delete();
      end
      for_aw.delete();
      for_w.delete();
      beat      <= 0;
      order_ok  <= 1'b1;
      aw_ok     <= 1'b1;
      bounds_ok <= 1'b1;
      kept_ok   <= 1'b1;
    end else begin
      order_ok  <= 1'b1;
      aw_ok     <= 1'b1;
      bounds_ok <= 1'b1;
      kept_ok   <= 1'b1;

      // a beat on W belongs to the oldest granted burst with beats left, at its address plus 32 per beat
      if (o_m_axi_wvalid && i_m_axi_wready) begin
        if (for_w.size() == 0) begin
          bounds_ok <= 1'b0;
        end else begin
          automatic burst_t head = for_w[0];
          automatic axi_addr_t start = head.addr + axi_addr_t'(beat * 32);
          automatic job_bounds_t win = window[head.job];
          automatic logic in_window;
          case (head.port)
            2'd0: in_window = fits(win.luma_lo, win.luma_hi, start) || fits(win.chroma_lo, win.chroma_hi, start)
                              || fits(win.ref_lo, win.ref_hi, start);
            2'd1: in_window = fits(win.mf_lo, win.mf_hi, start);
            default: in_window = fits(win.context_lo, win.context_hi, start);
          endcase
          if (!(in_window || o_m_axi_w.strb == '0) || o_m_axi_w.last != (beat == int'(head.len))) begin
            bounds_ok <= 1'b0;
          end
          // a beat inside keeps the strobes its port was given
          if (given[head.port].size() == 0 || (in_window && o_m_axi_w.strb != given[head.port][0])) begin
            kept_ok <= 1'b0;
          end
          if (given[head.port].size() != 0) begin
            void'(given[head.port].pop_front());
          end
          if (o_m_axi_w.last) begin
            void'(for_w.pop_front());
            beat <= 0;
          end else begin
            beat <= beat + 1;
          end
        end
      end

      if (o_m_axi_awvalid && i_m_axi_awready) begin
        if (for_aw.size() == 0 || for_aw[0].addr != o_m_axi_aw.addr || 8'(for_aw[0].len) != o_m_axi_aw.len) begin
          aw_ok <= 1'b0;
        end
        if (for_aw.size() != 0) begin
          void'(for_aw.pop_front());
        end
      end

      // a grant takes the oldest request of its port
      if (grant_valid) begin
        if (asked[grant_port].size() == 0) begin
          order_ok <= 1'b0;
        end else begin
          automatic mem_wr_req_t req = asked[grant_port].pop_front();
          automatic burst_t granted = '{2'(grant_port), req.job, req.addr, req.len};
          for_aw.push_back(granted);
          for_w.push_back(granted);
        end
      end

      for (int p = 0; p < PORTS; p++) begin
        if (i_req_valid[p] && o_req_ready[p]) begin
          asked[p].push_back(i_req[p]);
        end
        if (i_data_valid[p] && o_data_ready[p]) begin
          given[p].push_back(i_data[p].strb);
        end
      end
    end
    if (i_bounds_valid) begin
      window[i_bounds_job] <= i_bounds;
    end
  end

  // bursts granted in request order per port, AW in grant order
  a_grant_order: assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok);
  a_aw_order: assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_ok);
  // a beat outside the windows of its port and job changes no byte
  a_bounds: assert property (@(posedge i_clk) disable iff (!i_rst_n) bounds_ok);
  // and one inside keeps its strobes
  a_kept: assert property (@(posedge i_clk) disable iff (!i_rst_n) kept_ok);

endmodule

bind nv_axi_wr nv_axi_wr_sva #(.PORTS(PORTS)) u_wr_sva (.*);
