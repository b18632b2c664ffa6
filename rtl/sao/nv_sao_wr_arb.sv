module nv_sao_wr_arb
  import nv_axi_pkg::*;
#(
    parameter int unsigned SOURCES   = 2,
    parameter int unsigned RSP_DEPTH = 64
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // sources
    input  logic         [SOURCES-1:0] i_req_valid,
    output logic         [SOURCES-1:0] o_req_ready,
    input  mem_wr_req_t  [SOURCES-1:0] i_req,
    input  logic         [SOURCES-1:0] i_data_valid,
    output logic         [SOURCES-1:0] o_data_ready,
    input  mem_wr_data_t [SOURCES-1:0] i_data,
    output logic         [SOURCES-1:0] o_rsp_valid,
    // shared write port
    output logic                       o_wr_req_valid,
    input  logic                       i_wr_req_ready,
    output mem_wr_req_t                o_wr_req,
    output logic                       o_wr_data_valid,
    input  logic                       i_wr_data_ready,
    output mem_wr_data_t               o_wr_data,
    input  logic                       i_wr_rsp_valid
);

  localparam int unsigned SOURCE_W = SOURCES > 1 ? $clog2(SOURCES) : 1;
  localparam int unsigned ORDER_DEPTH = 4;

  // round-robin grant, one a cycle. A stalled request keeps its grant, so its offer stays stable.
  logic [SOURCE_W-1:0] last_r;
  logic                hold_r;
  logic [SOURCE_W-1:0] hold_source_r;
  logic [SOURCE_W-1:0] grant;
  logic                grant_valid;
  logic                order_ready;
  logic                route_ready;
  logic                issue;

  always_comb begin
    grant_valid = 1'b0;
    grant       = last_r;
    // sources after the last grant first, then the others
    for (int pass = 0; pass < 2; pass++) begin
      for (int source = 0; source < SOURCES; source++) begin
        if (!grant_valid && i_req_valid[source] && ((pass == 0) == (source > int'(last_r)))) begin
          grant_valid = 1'b1;
          grant       = SOURCE_W'(source);
        end
      end
    end
    if (hold_r) begin
      grant_valid = 1'b1;
      grant       = hold_source_r;
    end
  end

  assign issue          = grant_valid && i_wr_req_ready && order_ready && route_ready;
  assign o_wr_req_valid = grant_valid && order_ready && route_ready;
  assign o_wr_req       = i_req[grant];

  always_comb begin
    o_req_ready = '0;
    o_req_ready[grant] = issue;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r        <= '0;
      hold_r        <= 1'b0;
      hold_source_r <= '0;
    end else begin
      hold_r        <= o_wr_req_valid && !i_wr_req_ready;
      hold_source_r <= grant;
      if (issue) begin
        last_r <= grant;
      end
    end
  end

  // data in request order
  logic                order_valid;
  logic [SOURCE_W-1:0] order_head;
  logic                data_last;

  nv_fifo #(
      .WIDTH(SOURCE_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(issue),
      .o_push_ready(order_ready),
      .i_push_data(grant),
      .o_pop_valid(order_valid),
      .i_pop_ready(data_last),
      .o_pop_data(order_head),
      .o_count()
  );

  assign o_wr_data_valid = order_valid && i_data_valid[order_head];
  assign o_wr_data       = i_data[order_head];
  assign data_last       = o_wr_data_valid && i_wr_data_ready && o_wr_data.last;

  always_comb begin
    o_data_ready = '0;
    o_data_ready[order_head] = order_valid && i_wr_data_ready;
  end

  // responses in request order
  logic                route_valid;
  logic [SOURCE_W-1:0] route_head;

  nv_fifo #(
      .WIDTH(SOURCE_W),
      .DEPTH(RSP_DEPTH)
  ) u_route (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(issue),
      .o_push_ready(route_ready),
      .i_push_data(grant),
      .o_pop_valid(route_valid),
      .i_pop_ready(i_wr_rsp_valid),
      .o_pop_data(route_head),
      .o_count()
  );

  always_comb begin
    o_rsp_valid = '0;
    o_rsp_valid[route_head] = i_wr_rsp_valid;
  end

`ifndef SYNTHESIS
  property p_rsp_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_wr_rsp_valid |-> route_valid;
  endproperty
  assert property (p_rsp_expected);

  property p_data_after_request;
    @(posedge i_clk) disable iff (!i_rst_n) o_wr_data_valid |-> order_valid;
  endproperty
  assert property (p_data_after_request);

  property p_request_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_wr_req_valid && !i_wr_req_ready) |=> (o_wr_req_valid && $stable(
        o_wr_req
    ));
  endproperty
  assert property (p_request_held);
`endif

endmodule
