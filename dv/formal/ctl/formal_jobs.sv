module formal_jobs (
  input logic                i_clk,
  input logic                i_enable,
  input logic [31:0]         i_job_limit,
  input logic                i_commit,
  input nv_pkg::stream_t     i_commit_stream,
  input nv_pkg::addr_t       i_commit_context,
  input logic                i_fe_job_ready,
  input logic                i_hdr_job_ready,
  input logic                i_progress_valid,
  input nv_pkg::job_t        i_progress_job,
  input logic                i_progress_concealed,
  input logic                i_progress_pic_end,
  input logic                i_pic_info_valid,
  input nv_pkg::pic_info_t   i_pic_info,
  input logic                i_pic_done_valid,
  input nv_pkg::job_t        i_pic_done,
  input logic                i_err_count_valid,
  input nv_pkg::job_t        i_err_count_job,
  input logic                i_comp_full
);
  import nv_pkg::*;

  localparam int unsigned SLOTS = MAX_JOBS;
  // cycles from a finished oldest job to its completion, and from a free front-end record to the next load
  localparam int unsigned DONE_WAIT = 6;
  localparam int unsigned LOAD_WAIT = 8;

  logic rst_n;
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end
  assign rst_n = !init_r;

  // the tag of each job is its commit number
  logic [7:0] commit_number_r;
  job_rec_t   commit_rec;

  always_comb begin
    commit_rec        = '0;
    commit_rec.tag    = 16'(commit_number_r);
    commit_rec.stream = i_commit_stream;
  end

  logic [4:0]         count;
  logic               full;
  logic               busy;
  logic               fe_job_valid;
  job_start_t         fe_job;
  logic               hdr_job_valid;
  job_start_t         hdr_job;
  logic               kill_valid;
  job_t               kill;
  logic               job_done_valid;
  job_t               job_done;
  logic               comp_push;
  logic [8*32-1:0]    comp_record;
  stream_t [SLOTS-1:0] slot_stream;
  tag_t [SLOTS-1:0]    slot_tag;

  // the queue as the specification describes it: a ring of slots in commit order
  job_t       tail_r;
  job_t       head_r;
  job_t       fe_next_r;
  logic [4:0] live_count_r;
  logic [SLOTS-1:0] live_r;
  logic [SLOTS-1:0] started_r;
  logic [SLOTS-1:0] left_r;
  logic [SLOTS-1:0] finished_r;
  logic [SLOTS-1:0] info_r;
  logic [7:0] tag_r[SLOTS];
  stream_t    stream_r[SLOTS];
  logic       commit;
  logic       fe_pop;
  logic       info_ends;

  assign commit    = i_commit && !full;
  assign fe_pop    = fe_job_valid && i_fe_job_ready;
  assign info_ends = i_pic_info.status == DONE_NO_PICTURE || i_pic_info.status == DONE_SKIPPED;

  // the units report only on jobs they hold
  always_comb begin
    assume (i_job_limit < 32'd48);
    assume (!i_progress_valid || (live_r[i_progress_job] && started_r[i_progress_job] && !left_r[i_progress_job]));
    assume (!i_pic_info_valid || (live_r[i_pic_info.job] && started_r[i_pic_info.job] && !info_r[i_pic_info.job]
                                  && !left_r[i_pic_info.job]));
    assume (!i_pic_done_valid || (live_r[i_pic_done] && left_r[i_pic_done] && !finished_r[i_pic_done]));
    assume (!(i_pic_info_valid && i_progress_valid && i_pic_info.job == i_progress_job));
    assume (i_pic_info.status != DONE_ABORTED);
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      commit_number_r <= '0;
      tail_r          <= '0;
      head_r          <= '0;
      fe_next_r       <= '0;
      live_count_r    <= '0;
      live_r          <= '0;
      started_r       <= '0;
      left_r          <= '0;
      finished_r      <= '0;
      info_r          <= '0;
    end else begin
      live_count_r <= live_count_r + 5'(commit) - 5'(job_done_valid);
      if (job_done_valid) begin
        head_r           <= head_r + 1'b1;
        live_r[job_done] <= 1'b0;
      end
      if (commit) begin
        commit_number_r  <= commit_number_r + 1'b1;
        tail_r           <= tail_r + 1'b1;
        live_r[tail_r]   <= 1'b1;
        started_r[tail_r]  <= 1'b0;
        left_r[tail_r]     <= 1'b0;
        finished_r[tail_r] <= 1'b0;
        info_r[tail_r]     <= 1'b0;
        tag_r[tail_r]      <= commit_number_r;
        stream_r[tail_r]   <= i_commit_stream;
      end
      if (fe_pop) begin
        fe_next_r                <= fe_next_r + 1'b1;
        started_r[fe_job.job]    <= 1'b1;
      end
      if (i_progress_valid && i_progress_pic_end) begin
        left_r[i_progress_job] <= 1'b1;
      end
      if (i_pic_info_valid) begin
        info_r[i_pic_info.job] <= 1'b1;
        if (info_ends) begin
          left_r[i_pic_info.job]     <= 1'b1;
          finished_r[i_pic_info.job] <= 1'b1;
        end
      end
      if (i_pic_done_valid) begin
        finished_r[i_pic_done] <= 1'b1;
      end
    end
  end

  // waits that must end: the oldest job finished with room for its record, a queued job behind a free record
  logic [3:0] done_wait_r;
  logic [3:0] load_wait_r;
  logic       done_due;
  logic       load_due;

  assign done_due = live_r[head_r] && finished_r[head_r] && !i_comp_full;
  assign load_due = i_enable && !fe_job_valid && fe_next_r != tail_r && live_r[fe_next_r] && !started_r[fe_next_r];

  always_ff @(posedge i_clk) begin
    if (!rst_n || job_done_valid) begin
      done_wait_r <= '0;
    end else if (done_due && done_wait_r != '1) begin
      done_wait_r <= done_wait_r + 1'b1;
    end
    if (!rst_n || !load_due) begin
      load_wait_r <= '0;
    end else if (load_wait_r != '1) begin
      load_wait_r <= load_wait_r + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      // refused only when 16 jobs are held, and never more held
      a_room: assert (!full || live_count_r == 5'(SLOTS));
      a_no_overwrite: assert (!commit || !live_r[tail_r] || (job_done_valid && job_done == tail_r));
      a_done_wait: assert (done_wait_r <= 4'(DONE_WAIT));
      a_load_wait: assert (load_wait_r <= 4'(LOAD_WAIT));
      a_push_with_done: assert (comp_push == job_done_valid);
    end
    if (rst_n && fe_pop) begin
      // every accepted job goes to the front end once, in commit order, with its own record
      a_fe_order: assert (fe_job.job == fe_next_r && live_r[fe_next_r] && !started_r[fe_next_r]);
      a_fe_record: assert (fe_job.rec.tag == 16'(tag_r[fe_next_r]) && fe_job.rec.stream == stream_r[fe_next_r]);
    end
    if (rst_n && job_done_valid) begin
      // completes once, oldest first, after it finished, and under its own tag
      a_done_order: assert (job_done == head_r && live_r[head_r] && finished_r[head_r]);
      a_done_record: assert (comp_record[31:16] == 16'(tag_r[head_r]) && comp_record[7:4] == stream_r[head_r]);
    end
  end

  // depth reached: a full queue, a completion, a front-end job of another stream behind a killed one
  always_comb begin
    if (rst_n) begin
      c_full: cover (full && commit_number_r == 8'(SLOTS));
      c_switch: cover (job_done_valid && kill_valid && fe_pop && fe_job.rec.stream != stream_r[head_r]);
      c_reuse: cover (job_done_valid && commit && tail_r == job_done);
    end
  end

  nv_ctl_jobs u_jobs (
    .i_clk(i_clk),
    .i_rst_n(rst_n),
    .i_enable(i_enable),
    .i_job_limit(i_job_limit),
    .i_commit(i_commit),
    .i_commit_rec(commit_rec),
    .i_commit_context(i_commit_context),
    .o_count(count),
    .o_full(full),
    .o_busy(busy),
    .o_fe_job_valid(fe_job_valid),
    .i_fe_job_ready(i_fe_job_ready),
    .o_fe_job(fe_job),
    .o_hdr_job_valid(hdr_job_valid),
    .i_hdr_job_ready(i_hdr_job_ready),
    .o_hdr_job(hdr_job),
    .o_bounds_valid(),
    .o_bounds(),
    .o_bounds_job(),
    .o_kill_valid(kill_valid),
    .o_kill(kill),
    .o_expire_valid(),
    .o_expire_job(),
    .i_progress_valid(i_progress_valid),
    .i_progress_job(i_progress_job),
    .i_progress_concealed(i_progress_concealed),
    .i_progress_pic_end(i_progress_pic_end),
    .i_pic_info_valid(i_pic_info_valid),
    .i_pic_info(i_pic_info),
    .i_pic_done_valid(i_pic_done_valid),
    .i_pic_done(i_pic_done),
    .i_err_count_valid(i_err_count_valid),
    .i_err_count_job(i_err_count_job),
    .o_job_done_valid(job_done_valid),
    .o_job_done(job_done),
    .o_job_done_damaged(),
    .o_fe_active(),
    .o_fe_job_current(),
    .o_slot_stream(slot_stream),
    .o_slot_tag(slot_tag),
    .o_slot_poc(),
    .o_comp_push(comp_push),
    .o_comp_record(comp_record),
    .i_comp_full(i_comp_full)
  );

endmodule
