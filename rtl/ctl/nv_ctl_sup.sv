module nv_ctl_sup (
    input logic i_clk,
    input logic i_rst_n,
    input logic [31:0] i_ctu_limit,
    input logic i_fe_active,
    input nv_pkg::job_t i_fe_job,
    input logic i_progress_valid,
    input nv_pkg::job_t i_progress_job,
    input nv_pkg::ctb_addr_t i_progress_addr,
    input logic i_progress_pic_end,
    input logic i_fe_held,
    input logic i_resid_err_valid,
    input nv_pkg::job_t i_resid_err_job,
    input logic i_conceal_query_valid,
    output logic o_conceal_query_ready,
    input nv_pkg::conceal_query_t i_conceal_query,
    output logic o_conceal_rsp_valid,
    output nv_pkg::conceal_rsp_t o_conceal_rsp,
    output logic o_ctu_abort_valid,
    output nv_pkg::job_t o_ctu_abort,
    output logic o_watchdog_valid,
    output nv_pkg::err_event_t o_watchdog,
    output logic o_order_valid,
    output nv_pkg::err_event_t o_order
);
  import nv_pkg::*;

  localparam logic [7:0] DETAIL_CTU_WATCHDOG = 8'd1;

  // next expected CTU of the picture in the front end
  logic track_valid_r;
  job_t track_job_r;
  ctb_addr_t expected_r;
  logic progress_ctu;
  ctb_addr_t progress_next;

  assign progress_ctu  = i_progress_valid && !i_progress_pic_end;
  assign progress_next = i_progress_addr + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_valid_r <= 1'b0;
    end else if (i_progress_valid) begin
      track_valid_r <= !i_progress_pic_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (progress_ctu) begin
      track_job_r <= i_progress_job;
      expected_r  <= progress_next;
    end
  end

  // query: a progress pulse in the same cycle counts
  logic query_ready_r;
  logic query;
  ctb_addr_t expected;
  ctb_addr_t target;

  assign o_conceal_query_ready = query_ready_r && i_rst_n;
  assign query = i_conceal_query_valid && o_conceal_query_ready;

  always_comb begin
    if (progress_ctu && i_progress_job == i_conceal_query.job) begin
      expected = progress_next;
    end else if (track_valid_r && track_job_r == i_conceal_query.job) begin
      expected = expected_r;
    end else begin
      expected = '0;
    end
    if (i_conceal_query.pic_end || i_conceal_query.next_ts > i_conceal_query.size_ctbs) begin
      target = i_conceal_query.size_ctbs;
    end else begin
      target = i_conceal_query.next_ts;
    end
  end

  logic rsp_valid_r;
  conceal_rsp_t rsp_r;
  logic order_valid_r;
  err_event_t order_r;
  logic skip;

  assign skip = target < expected;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_ready_r <= 1'b0;
      rsp_valid_r   <= 1'b0;
      order_valid_r <= 1'b0;
    end else begin
      query_ready_r <= 1'b1;
      rsp_valid_r   <= query;
      order_valid_r <= query && skip;
    end
  end

  always_ff @(posedge i_clk) begin
    if (query) begin
      rsp_r.skip_slice   <= skip;
      rsp_r.count        <= skip ? '0 : target - expected;
      order_r            <= '0;
      order_r.err_class  <= ERR_SLICE_ORDER;
      order_r.job        <= i_conceal_query.job;
      order_r.slice_addr <= i_conceal_query.next_ts;
      order_r.ctb_addr   <= expected;
    end
  end

  assign o_conceal_rsp_valid = rsp_valid_r;
  assign o_conceal_rsp       = rsp_r;
  assign o_order_valid       = order_valid_r;
  assign o_order             = order_r;

  // CTU watchdog: counts while a job is in the front end and the front end is not held
  logic [31:0] count_r;
  job_t watched_r;
  logic restart;
  logic expire;
  logic abort_valid_r;
  job_t abort_r;
  logic watchdog_valid_r;
  err_event_t watchdog_r;

  // a CTU is timed from its slice's query or the previous CTU's progress pulse, so header parsing is not counted
  logic watching_r;
  logic watching_nxt;
  logic fe_query;

  assign fe_query = query && i_conceal_query.job == i_fe_job;

  always_comb begin
    watching_nxt = watching_r;
    if (watched_r != i_fe_job || (i_progress_valid && i_progress_pic_end)) begin
      watching_nxt = 1'b0;
    end
    if (fe_query || progress_ctu) begin
      watching_nxt = 1'b1;
    end
  end

  // one expiry per CTU: the watchdog is armed again by the next progress pulse or front-end job
  logic armed_r;
  logic counting;

  assign counting = watching_r && i_fe_active && !i_fe_held;
  assign expire   = armed_r && counting && i_ctu_limit != '0 && count_r >= i_ctu_limit;
  assign restart  = i_progress_valid || fe_query || watched_r != i_fe_job || expire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r          <= '0;
      watched_r        <= '0;
      armed_r          <= 1'b1;
      watching_r       <= 1'b0;
      abort_valid_r    <= 1'b0;
      watchdog_valid_r <= 1'b0;
    end else begin
      watched_r  <= i_fe_job;
      watching_r <= watching_nxt;
      if (i_progress_valid || watched_r != i_fe_job) begin
        armed_r <= 1'b1;
      end else if (expire) begin
        armed_r <= 1'b0;
      end
      if (restart) begin
        count_r <= '0;
      end else if (counting && count_r != '1) begin
        count_r <= count_r + 1'b1;
      end
      // a residual syntax error aborts the slice as well, because nv_ctu takes aborts only from here
      abort_valid_r    <= expire || i_resid_err_valid;
      watchdog_valid_r <= expire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_resid_err_valid && !expire) begin
      abort_r <= i_resid_err_job;
    end
    if (expire) begin
      abort_r              <= i_fe_job;
      watchdog_r           <= '0;
      watchdog_r.err_class <= ERR_WATCHDOG;
      watchdog_r.detail    <= DETAIL_CTU_WATCHDOG;
      watchdog_r.job       <= i_fe_job;
      watchdog_r.ctb_addr  <= track_valid_r && track_job_r == i_fe_job ? expected_r : '0;
    end
  end

  assign o_ctu_abort_valid = abort_valid_r;
  assign o_ctu_abort       = abort_r;
  assign o_watchdog_valid  = watchdog_valid_r;
  assign o_watchdog        = watchdog_r;

`ifndef SYNTHESIS
  property p_no_count_while_idle;
    @(posedge i_clk) disable iff (!i_rst_n) (!counting && !restart) |=> $stable(
        count_r
    );
  endproperty
  assert property (p_no_count_while_idle);

  property p_rsp_after_query;
    @(posedge i_clk) disable iff (!i_rst_n) o_conceal_rsp_valid |-> $past(
        query
    );
  endproperty
  assert property (p_rsp_after_query);
`endif

endmodule
