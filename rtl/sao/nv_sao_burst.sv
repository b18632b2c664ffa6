module nv_sao_burst
  import nv_pkg::*;
  import nv_axi_pkg::*;
  import nv_sao_pkg::*;
#(
    parameter int unsigned DATA_DEPTH = 8,
    parameter int unsigned REQ_DEPTH  = 4,
    parameter int unsigned MARK_DEPTH = 4
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // bursts from the writer
    input  logic                                      i_req_valid,
    output logic                                      o_req_ready,
    input  mem_wr_req_t                               i_req,
    input  logic                                      i_data_valid,
    output logic                                      o_data_ready,
    input  mem_wr_data_t                              i_data,
    output logic         [$clog2(DATA_DEPTH + 1)-1:0] o_data_count,
    // row marks and the picture's end
    input  logic                                      i_mark_valid,
    output logic                                      o_mark_ready,
    input  logic         [                     Y_W:0] i_mark_rows,
    input  logic                                      i_mark_finish,
    // write port
    output logic                                      o_wr_req_valid,
    input  logic                                      i_wr_req_ready,
    output mem_wr_req_t                               o_wr_req,
    output logic                                      o_wr_data_valid,
    input  logic                                      i_wr_data_ready,
    output mem_wr_data_t                              o_wr_data,
    input  logic                                      i_wr_rsp_valid,
    // acknowledged rows
    output logic         [                     Y_W:0] o_rows,
    output logic                                      o_done
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned COMPLETE_W = $clog2(DATA_DEPTH) + 1;

  typedef struct packed {
    logic [COUNT_W-1:0] issued;
    logic [Y_W:0]       rows;
    logic               finish;
  } mark_t;

  logic  [   COUNT_W-1:0] issued_r;
  logic  [   COUNT_W-1:0] acked_r;
  logic  [         Y_W:0] rows_r;
  logic  [COMPLETE_W-1:0] complete_r;

  logic                   req_push;
  logic                   req_valid;
  logic                   req_pop;
  logic                   data_push;
  logic                   mark_push;
  mark_t                  mark_in;
  logic                   mark_valid;
  logic                   mark_pop;
  mark_t                  mark_head;

  assign req_push = i_req_valid && o_req_ready;
  assign data_push = i_data_valid && o_data_ready;
  assign mark_push = i_mark_valid && o_mark_ready;

  assign mark_in.issued = issued_r;
  assign mark_in.rows = i_mark_rows;
  assign mark_in.finish = i_mark_finish;

  // queues
  nv_fifo #(
      .WIDTH($bits(mem_wr_req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(i_req_valid),
      .o_push_ready(o_req_ready),
      .i_push_data(i_req),
      .o_pop_valid(req_valid),
      .i_pop_ready(req_pop),
      .o_pop_data(o_wr_req),
      .o_count()
  );

  nv_fifo #(
      .WIDTH($bits(mem_wr_data_t)),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(i_data_valid),
      .o_push_ready(o_data_ready),
      .i_push_data(i_data),
      .o_pop_valid(o_wr_data_valid),
      .i_pop_ready(i_wr_data_ready),
      .o_pop_data(o_wr_data),
      .o_count(o_data_count)
  );

  nv_fifo #(
      .WIDTH($bits(mark_t)),
      .DEPTH(MARK_DEPTH)
  ) u_mark_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(i_mark_valid),
      .o_push_ready(o_mark_ready),
      .i_push_data(mark_in),
      .o_pop_valid(mark_valid),
      .i_pop_ready(mark_pop),
      .o_pop_data(mark_head),
      .o_count()
  );

  // a request leaves only when its burst's last beat is in the data FIFO, so a port shared with another
  // writer never waits on this writer's commands
  assign req_pop        = req_valid && i_wr_req_ready && complete_r != '0;
  assign o_wr_req_valid = req_valid && complete_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r   <= '0;
      acked_r    <= '0;
      rows_r     <= '0;
      complete_r <= '0;
    end else begin
      issued_r   <= issued_r + COUNT_W'(req_push);
      acked_r    <= acked_r + COUNT_W'(i_wr_rsp_valid);
      complete_r <= complete_r + COMPLETE_W'(data_push && i_data.last) - COMPLETE_W'(req_pop);
      if (mark_pop) begin
        rows_r <= mark_head.finish ? '0 : mark_head.rows;
      end
    end
  end

  // a mark takes effect once every write issued before it is acknowledged. The count is compared at or past
  // the mark's, because marks with equal counts follow each other and the next picture's acknowledges can
  // move the count on between them.
  logic signed [COUNT_W-1:0] acked_past;

  assign acked_past = acked_r - mark_head.issued;
  assign mark_pop   = mark_valid && acked_past >= 0;
  assign o_rows     = rows_r;
  assign o_done     = mark_pop && mark_head.finish;

`ifndef SYNTHESIS
  property p_req_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> o_req_ready;
  endproperty
  assert property (p_req_room);

  property p_data_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_data_valid |-> o_data_ready;
  endproperty
  assert property (p_data_room);

  property p_mark_after_requests;
    @(posedge i_clk) disable iff (!i_rst_n) mark_push |-> !i_req_valid;
  endproperty
  assert property (p_mark_after_requests);

  property p_complete_bound;
    @(posedge i_clk) disable iff (!i_rst_n) complete_r != '1;
  endproperty
  assert property (p_complete_bound);

  property p_no_overtake;
    @(posedge i_clk) disable iff (!i_rst_n) i_wr_rsp_valid |-> acked_r != issued_r;
  endproperty
  assert property (p_no_overtake);
`endif

endmodule
