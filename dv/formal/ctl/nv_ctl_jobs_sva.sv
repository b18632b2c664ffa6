module nv_ctl_jobs_sva
  import nv_pkg::*;
(
  input logic            i_clk,
  input logic            i_rst_n,
  input logic            i_enable,
  input logic            i_commit,
  input job_rec_t        i_commit_rec,
  input logic            o_full,
  input logic            o_fe_job_valid,
  input logic            i_fe_job_ready,
  input job_start_t      o_fe_job,
  input logic            i_progress_valid,
  input job_t            i_progress_job,
  input logic            i_progress_pic_end,
  input logic            i_pic_info_valid,
  input pic_info_t       i_pic_info,
  input logic            i_pic_done_valid,
  input job_t            i_pic_done,
  input logic            o_job_done_valid,
  input job_t            o_job_done,
  input logic            o_comp_push,
  input logic [8*32-1:0] o_comp_record,
  input logic            i_comp_full,
  input logic [MAX_JOBS-1:0] i_err_busy
);

  localparam int unsigned SLOTS     = MAX_JOBS;
  localparam int unsigned DONE_WAIT = 6;
  localparam int unsigned LOAD_WAIT = 8;

  logic                commit;
  logic                fe_pop;
  job_t                tail;
  job_t                head;
  job_t                fe_next;
  logic [4:0]          live_count;
  logic [SLOTS-1:0]    live;
  logic [SLOTS-1:0]    started;
  logic [SLOTS-1:0]    finished;
  tag_t                tag [SLOTS];
  stream_t             stream [SLOTS];
  logic [3:0]          done_wait;
  logic [3:0]          load_wait;

  assign commit = i_commit && !o_full;
  assign fe_pop = o_fe_job_valid && i_fe_job_ready;

  nv_ctl_jobs_model u_model (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_enable(i_enable),
    .i_commit(commit),
    .i_commit_rec(i_commit_rec),
    .i_fe_pop(fe_pop),
    .i_fe_job(o_fe_job.job),
    .i_fe_job_valid(o_fe_job_valid),
    .i_progress_valid(i_progress_valid),
    .i_progress_job(i_progress_job),
    .i_progress_pic_end(i_progress_pic_end),
    .i_pic_info_valid(i_pic_info_valid),
    .i_pic_info(i_pic_info),
    .i_pic_done_valid(i_pic_done_valid),
    .i_pic_done(i_pic_done),
    .i_job_done_valid(o_job_done_valid),
    .i_job_done(o_job_done),
    .i_comp_full(i_comp_full),
    .i_err_busy(i_err_busy),
    .o_tail(tail),
    .o_head(head),
    .o_fe_next(fe_next),
    .o_live_count(live_count),
    .o_live(live),
    .o_started(started),
    .o_left(),
    .o_finished(finished),
    .o_info(),
    .o_tag(tag),
    .o_stream(stream),
    .o_done_wait(done_wait),
    .o_load_wait(load_wait)
  );

  // refused only when 16 jobs are held
  a_room: assert property (@(posedge i_clk) disable iff (!i_rst_n) o_full |-> live_count == 5'(SLOTS));
  a_no_overwrite: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit |-> !live[tail] || (o_job_done_valid && o_job_done == tail));

  // to the front end once each, in commit order, with its own record
  a_fe_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fe_pop |-> o_fe_job.job == fe_next && live[fe_next] && !started[fe_next]);
  a_fe_record: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fe_pop |-> o_fe_job.rec.tag == tag[fe_next] && o_fe_job.rec.stream == stream[fe_next]);
  a_load_wait: assert property (@(posedge i_clk) disable iff (!i_rst_n) load_wait <= 4'(LOAD_WAIT));

  // completes once, oldest first, after it finished, and under its own identity
  a_done_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_done_valid |-> o_job_done == head && live[head] && finished[head]);
  a_done_record: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_done_valid |-> o_comp_record[31:16] == tag[head] && o_comp_record[7:4] == stream[head]);
  a_push_with_done: assert property (@(posedge i_clk) disable iff (!i_rst_n) o_comp_push == o_job_done_valid);
  a_done_wait: assert property (@(posedge i_clk) disable iff (!i_rst_n) done_wait <= 4'(DONE_WAIT));

endmodule

bind nv_ctl_jobs nv_ctl_jobs_sva u_jobs_sva (.*);
