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
  input nv_pkg::err_add_t [nv_pkg::MAX_JOBS-1:0] i_err_add,
  input logic [nv_pkg::MAX_JOBS-1:0] i_err_busy,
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

  job_t             tail;
  job_t             head;
  job_t             fe_next;
  logic [4:0]       live_count;
  logic [SLOTS-1:0] live;
  logic [SLOTS-1:0] started;
  logic [SLOTS-1:0] left;
  logic [SLOTS-1:0] finished;
  logic [SLOTS-1:0] info;
  tag_t             tag [SLOTS];
  stream_t          stream [SLOTS];
  logic [3:0]       done_wait;
  logic [3:0]       load_wait;
  logic             commit;
  logic             fe_pop;

  assign commit = i_commit && !full;
  assign fe_pop = fe_job_valid && i_fe_job_ready;

  // the units report only on jobs they hold; the header parser repeats a decoded picture's information at its
  // end, which can meet a progress pulse of the same job and come after the front end's last one
  always_comb begin
    assume (i_job_limit < 32'd48);
    assume (!i_progress_valid || (live[i_progress_job] && started[i_progress_job] && !left[i_progress_job]));
    assume (!i_pic_info_valid || (live[i_pic_info.job] && started[i_pic_info.job]
                                  && (info[i_pic_info.job]
                                      ? i_pic_info.status == DONE_DECODED && !finished[i_pic_info.job]
                                      : !left[i_pic_info.job])));
    assume (!i_pic_done_valid || (live[i_pic_done] && left[i_pic_done] && !finished[i_pic_done]));
    assume (!(i_pic_info_valid && i_progress_valid && i_pic_info.job == i_progress_job
              && i_pic_info.status != DONE_DECODED));
    assume (i_pic_info.status != DONE_ABORTED);
  end

  // the error path: a job's events are flagged in flight from before its finish is seen until they are counted,
  // and a flag rises only for a job that is held and not finished
  logic [SLOTS-1:0] err_busy_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      err_busy_r <= '0;
    end else begin
      err_busy_r <= i_err_busy;
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_err_path
    always_comb begin
      assume (i_err_add[s] == '0 || i_err_busy[s]);
      assume (!i_err_busy[s] || err_busy_r[s] || (live[s] && !finished[s]));
      assume (i_err_add[s] <= 5'd2);
      // none is counted against a job once its record is built, nor against a free slot
      if (rst_n && i_err_add[s] != '0) begin
        a_count_held: assert (live[s] && !(job_done_valid && job_done == job_t'(s)));
      end
    end
  end

  // events counted per slot since its commit, and the slots counted in the previous cycle
  logic [7:0]       err_model_r[SLOTS];
  logic [SLOTS-1:0] err_added_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!rst_n || (commit && tail == job_t'(s))) begin
        err_model_r[s] <= '0;
      end else begin
        err_model_r[s] <= err_model_r[s] + 8'(i_err_add[s]);
      end
      err_added_r[s] <= rst_n && i_err_add[s] != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      commit_number_r <= '0;
    end else if (commit) begin
      commit_number_r <= commit_number_r + 1'b1;
    end
  end

  nv_ctl_jobs_model u_model (
    .i_clk(i_clk),
    .i_rst_n(rst_n),
    .i_enable(i_enable),
    .i_commit(commit),
    .i_commit_rec(commit_rec),
    .i_fe_pop(fe_pop),
    .i_fe_job(fe_job.job),
    .i_fe_job_valid(fe_job_valid),
    .i_progress_valid(i_progress_valid),
    .i_progress_job(i_progress_job),
    .i_progress_pic_end(i_progress_pic_end),
    .i_pic_info_valid(i_pic_info_valid),
    .i_pic_info(i_pic_info),
    .i_pic_done_valid(i_pic_done_valid),
    .i_pic_done(i_pic_done),
    .i_job_done_valid(job_done_valid),
    .i_job_done(job_done),
    .i_comp_full(i_comp_full),
    .i_err_busy(i_err_busy),
    .o_tail(tail),
    .o_head(head),
    .o_fe_next(fe_next),
    .o_live_count(live_count),
    .o_live(live),
    .o_started(started),
    .o_left(left),
    .o_finished(finished),
    .o_info(info),
    .o_tag(tag),
    .o_stream(stream),
    .o_done_wait(done_wait),
    .o_load_wait(load_wait)
  );

  always_comb begin
    if (rst_n) begin
      // refused only when 16 jobs are held, and never more held
      a_room: assert (!full || live_count == 5'(SLOTS));
      a_no_overwrite: assert (!commit || !live[tail] || (job_done_valid && job_done == tail));
      a_done_wait: assert (done_wait <= 4'(DONE_WAIT));
      a_load_wait: assert (load_wait <= 4'(LOAD_WAIT));
      a_push_with_done: assert (comp_push == job_done_valid);
    end
    if (rst_n && fe_pop) begin
      // every accepted job goes to the front end once, in commit order, with its own record
      a_fe_order: assert (fe_job.job == fe_next && live[fe_next] && !started[fe_next]);
      a_fe_record: assert (fe_job.rec.tag == tag[fe_next] && fe_job.rec.stream == stream[fe_next]);
    end
    if (rst_n && job_done_valid) begin
      // completes once, oldest first, after it finished, and under its own tag
      a_done_order: assert (job_done == head && live[head] && finished[head]);
      a_done_record: assert (comp_record[31:16] == tag[head] && comp_record[7:4] == stream[head]);
      // every event of the job is in its record, and none is counted after the record was built
      a_done_errors: assert (comp_record[6*32 +: 8] == err_model_r[head] && !err_added_r[head]);
    end

  end

  // depth reached: a full queue, a completion, a front-end job of another stream behind a killed one
  always_comb begin
    if (rst_n) begin
      c_full: cover (full && commit_number_r == 8'(SLOTS));
      c_switch: cover (job_done_valid && kill_valid && fe_pop && fe_job.rec.stream != stream[head]);
      c_reuse: cover (job_done_valid && commit && tail == job_done);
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
    .i_hdr_poc_valid(1'b0),
    .i_hdr_poc('0),
    .i_pic_done_valid(i_pic_done_valid),
    .i_pic_done(i_pic_done),
    .i_err_add(i_err_add),
    .i_err_busy(i_err_busy),
    .i_err_bus('0),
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
