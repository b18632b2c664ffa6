module nv_axi_wport #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned MAX_OUTSTANDING = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_req_valid,
    output logic o_req_ready,
    input nv_axi_pkg::mem_wr_req_t i_req,
    input logic i_data_valid,
    output logic o_data_ready,
    input nv_axi_pkg::mem_wr_data_t i_data,
    output logic o_burst_valid,
    output nv_axi_pkg::mem_wr_req_t o_burst,
    input logic i_burst_grant,
    input logic i_beat_read,
    output nv_axi_pkg::mem_wr_data_t o_beat,
    input logic i_sent_valid,
    input logic i_sent_dropped,
    input logic i_b_valid,
    input logic [1:0] i_b_resp,
    output logic o_rsp_valid,
    output nv_axi_pkg::mem_wr_rsp_t o_rsp,
    output logic o_b_err_valid,
    output nv_pkg::job_t o_b_err_job,
    output logic [1:0] o_b_err_resp
);
  import nv_pkg::*;
  import nv_axi_pkg::*;

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned OUT_W = $clog2(MAX_OUTSTANDING + 1);

  // request queue
  logic req_valid;
  logic req_ready;
  logic [$clog2(3)-1:0] req_count;

  assign o_req_ready = req_ready && i_rst_n;

  nv_fifo #(
      .WIDTH($bits(mem_wr_req_t)),
      .DEPTH(2)
  ) u_req (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(i_req_valid),
      .o_push_ready(req_ready),
      .i_push_data(i_req),
      .o_pop_valid(req_valid),
      .i_pop_ready(i_burst_grant),
      .o_pop_data(o_burst),
      .o_count(req_count)
  );

  // beat buffer
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] bursts_r;
  logic [COUNT_W-1:0] bursts_nxt;
  logic [COUNT_W-1:0] bursts_up;
  logic [COUNT_W-1:0] bursts_down;
  logic push;
  logic data_ready_r;

  assign o_data_ready = data_ready_r && i_rst_n;
  assign push = i_data_valid && o_data_ready;

  nv_ram_1r1w #(
      .WIDTH($bits(mem_wr_data_t)),
      .DEPTH(DEPTH)
  ) u_beats (
      .i_clk(i_clk),
      .i_rd_en(i_beat_read),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(o_beat),
      .i_wr_en(push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_data)
  );

  assign bursts_up   = bursts_r + 1'b1;
  assign bursts_down = bursts_r - 1'b1;

  always_comb begin
    count_nxt  = count_r;
    bursts_nxt = bursts_r;
    if (push && !i_beat_read) begin
      count_nxt = count_r + 1'b1;
    end else if (i_beat_read && !push) begin
      count_nxt = count_r - 1'b1;
    end
    case ({
      push && i_data.last, i_burst_grant
    })
      2'b10:   bursts_nxt = bursts_up;
      2'b01:   bursts_nxt = bursts_down;
      default: bursts_nxt = bursts_r;
    endcase
  end

  // outstanding bursts: granted and not yet answered
  logic [OUT_W-1:0] outstanding_r;
  logic [OUT_W-1:0] outstanding_nxt;

  logic [OUT_W-1:0] outstanding_up;
  logic [OUT_W-1:0] outstanding_down;

  // both neighbours are computed from registers, so the late grant only selects
  assign outstanding_up   = outstanding_r + 1'b1;
  assign outstanding_down = outstanding_r - 1'b1;

  always_comb begin
    case ({
      i_burst_grant, i_b_valid
    })
      2'b10:   outstanding_nxt = outstanding_up;
      2'b01:   outstanding_nxt = outstanding_down;
      default: outstanding_nxt = outstanding_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      count_r       <= '0;
      bursts_r      <= '0;
      data_ready_r  <= 1'b1;
      outstanding_r <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (i_beat_read) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      count_r       <= count_nxt;
      bursts_r      <= bursts_nxt;
      data_ready_r  <= count_nxt != COUNT_W'(DEPTH);
      outstanding_r <= outstanding_nxt;
    end
  end

  assign o_burst_valid = req_valid && bursts_r != '0 && outstanding_r != OUT_W'(MAX_OUTSTANDING);

  // job and drop flag per burst
  logic job_valid;
  logic job_ready;
  job_t job_head;
  logic [OUT_W-1:0] job_count;
  logic drop_valid;
  logic drop_ready;
  logic drop_head;
  logic [OUT_W-1:0] drop_count;

  nv_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(MAX_OUTSTANDING)
  ) u_jobs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(i_burst_grant),
      .o_push_ready(job_ready),
      .i_push_data(o_burst.job),
      .o_pop_valid(job_valid),
      .i_pop_ready(i_b_valid),
      .o_pop_data(job_head),
      .o_count(job_count)
  );

  nv_fifo #(
      .WIDTH(1),
      .DEPTH(MAX_OUTSTANDING)
  ) u_drops (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(i_sent_valid),
      .o_push_ready(drop_ready),
      .i_push_data(i_sent_dropped),
      .o_pop_valid(drop_valid),
      .i_pop_ready(i_b_valid),
      .o_pop_data(drop_head),
      .o_count(drop_count)
  );

  // write response
  logic rsp_valid_r;
  mem_wr_rsp_t rsp_r;
  logic b_err_valid_r;
  job_t b_err_job_r;
  logic [1:0] b_err_resp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r   <= 1'b0;
      b_err_valid_r <= 1'b0;
    end else begin
      rsp_valid_r   <= i_b_valid;
      b_err_valid_r <= i_b_valid && i_b_resp[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_b_valid) begin
      rsp_r.error   <= i_b_resp[1];
      rsp_r.dropped <= drop_head;
      b_err_job_r   <= job_head;
      b_err_resp_r  <= i_b_resp;
    end
  end

  assign o_rsp_valid   = rsp_valid_r;
  assign o_rsp         = rsp_r;
  assign o_b_err_valid = b_err_valid_r;
  assign o_b_err_job   = b_err_job_r;
  assign o_b_err_resp  = b_err_resp_r;

`ifndef SYNTHESIS
  property p_grant_eligible;
    @(posedge i_clk) disable iff (!i_rst_n) i_burst_grant |-> o_burst_valid;
  endproperty
  assert property (p_grant_eligible);

  property p_read_buffered;
    @(posedge i_clk) disable iff (!i_rst_n) i_beat_read |-> count_r != '0;
  endproperty
  assert property (p_read_buffered);

  property p_b_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> (job_valid && drop_valid);
  endproperty
  assert property (p_b_expected);

  property p_fifo_room;
    @(posedge i_clk) disable iff (!i_rst_n)
      (!i_burst_grant || job_ready) && (!i_sent_valid || drop_ready);
  endproperty
  assert property (p_fifo_room);

  property p_drops_behind_jobs;
    @(posedge i_clk) disable iff (!i_rst_n) drop_count <= job_count;
  endproperty
  assert property (p_drops_behind_jobs);

  property p_req_queue;
    @(posedge i_clk) disable iff (!i_rst_n) req_valid == (req_count != '0);
  endproperty
  assert property (p_req_queue);

  property p_req_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (i_data_valid && !o_data_ready) |=> i_data_valid;
  endproperty
  assert property (p_req_stable);
`endif

endmodule
