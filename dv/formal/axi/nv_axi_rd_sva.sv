module nv_axi_rd_sva
  import nv_axi_pkg::*;
#(
  parameter int unsigned PORTS = 5
) (
  input logic                      i_clk,
  input logic                      i_rst_n,
  input logic [PORTS-1:0]          i_req_valid,
  input logic [PORTS-1:0]          o_req_ready,
  input mem_rd_req_t [PORTS-1:0]   i_req,
  input logic [PORTS-1:0]          o_data_valid,
  input mem_rd_data_t              o_data,
  input logic                      o_m_axi_arvalid,
  input logic                      i_m_axi_arready,
  input axi_ax_t                   o_m_axi_ar,
  input logic                      i_m_axi_rvalid,
  input logic                      o_m_axi_rready,
  input axi_r_t                    i_m_axi_r
);

  localparam int unsigned IDS = 1 << AXI_ID_W;

  function automatic axi_id_t port_id(input int unsigned port, input logic [2:0] sub_id);
    case (port)
      0:       return RID_BITSTREAM;
      1, 2:    return RID_CONTROL;
      3:       return RID_MOTION;
      default: return RID_REF_BASE + AXI_ID_W'(sub_id);
    endcase
  endfunction

  function automatic int unsigned id_credits(input axi_id_t id);
    case (id)
      RID_BITSTREAM: return CREDITS_BITSTREAM;
      RID_CONTROL:   return CREDITS_CONTROL;
      RID_MOTION:    return CREDITS_MOTION;
      default:       return id >= RID_REF_BASE ? CREDITS_PER_REF : 0;
    endcase
  endfunction

  typedef struct packed {
    axi_addr_t  addr;
    logic [3:0] len;
    logic [2:0] sub_id;
  } asked_t;

  // requests not yet on the bus per port, bursts on the bus per ID, beats due at the ports
  asked_t      asked[PORTS][$];
  int unsigned owner[IDS][$];
  int unsigned outstanding[IDS];
  int unsigned total;
  logic        due_valid[2];
  int unsigned due_port[2];
  logic        due_last[2];
  logic        due_error[2];
  logic        issue_ok;
  logic        credit_ok;
  logic        owner_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        asked[p].delete();
      end
      for (int i = 0; i < IDS; i++) begin
        owner[i].delete();
        outstanding[i] <= 0;
      end
      total        <= 0;
      due_valid[0] <= 1'b0;
      due_valid[1] <= 1'b0;
      issue_ok     <= 1'b1;
      credit_ok    <= 1'b1;
      owner_ok     <= 1'b1;
    end else begin
      automatic int unsigned taken = 0;
      issue_ok  <= 1'b1;
      credit_ok <= 1'b1;
      owner_ok  <= 1'b1;

      // a burst on the bus is the oldest waiting request of a port of its ID
      if (o_m_axi_arvalid && i_m_axi_arready) begin
        automatic bit found = 1'b0;
        for (int p = 0; p < PORTS && !found; p++) begin
          if (asked[p].size() != 0 && port_id(p, asked[p][0].sub_id) == o_m_axi_ar.id
              && asked[p][0].addr == o_m_axi_ar.addr && 8'(asked[p][0].len) == o_m_axi_ar.len) begin
            found = 1'b1;
            owner[o_m_axi_ar.id].push_back(p);
            void'(asked[p].pop_front());
          end
        end
        issue_ok <= found;
        taken = 1;
        if (outstanding[o_m_axi_ar.id] + 1 > id_credits(o_m_axi_ar.id)) begin
          credit_ok <= 1'b0;
        end
      end

      // each beat belongs to the oldest burst of its ID and is due at that burst's port two cycles later
      due_valid[0] <= 1'b0;
      if (i_m_axi_rvalid && o_m_axi_rready) begin
        if (owner[i_m_axi_r.id].size() == 0) begin
          owner_ok <= 1'b0;
        end else begin
          due_valid[0] <= 1'b1;
          due_port[0]  <= owner[i_m_axi_r.id][0];
          due_last[0]  <= i_m_axi_r.last;
          due_error[0] <= i_m_axi_r.resp inside {RESP_SLVERR, RESP_DECERR};
          if (i_m_axi_r.last) begin
            void'(owner[i_m_axi_r.id].pop_front());
          end
        end
      end
      due_valid[1] <= due_valid[0];
      due_port[1]  <= due_port[0];
      due_last[1]  <= due_last[0];
      due_error[1] <= due_error[0];

      for (int i = 0; i < IDS; i++) begin
        automatic int unsigned count = outstanding[i];
        if (o_m_axi_arvalid && i_m_axi_arready && o_m_axi_ar.id == AXI_ID_W'(i)) begin
          count++;
        end
        if (i_m_axi_rvalid && o_m_axi_rready && i_m_axi_r.last && i_m_axi_r.id == AXI_ID_W'(i) && count != 0) begin
          count--;
        end
        outstanding[i] <= count;
      end
      total <= total + taken - ((i_m_axi_rvalid && o_m_axi_rready && i_m_axi_r.last && total != 0) ? 1 : 0);

      for (int p = 0; p < PORTS; p++) begin
        if (i_req_valid[p] && o_req_ready[p]) begin
          asked[p].push_back('{i_req[p].addr, i_req[p].len, p == PORTS - 1 ? i_req[p].sub_id : 3'd0});
        end
      end
    end
  end

  // bursts go out per port in request order under the port's ID, within the credits of the ID's class
  a_issue_order: assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_ok);
  a_credits: assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_ok);
  a_outstanding: assert property (@(posedge i_clk) disable iff (!i_rst_n) total <= 64);
  // every beat answers an outstanding burst and reaches the port that asked, and only that port
  a_owner: assert property (@(posedge i_clk) disable iff (!i_rst_n) owner_ok);
  a_deliver_port: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data_valid == (due_valid[1] ? PORTS'(1) << due_port[1] : '0));
  a_deliver_beat: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      due_valid[1] |-> o_data.last == due_last[1] && o_data.error == due_error[1]);

endmodule

bind nv_axi_rd nv_axi_rd_sva #(.PORTS(PORTS)) u_rd_sva (.*);
