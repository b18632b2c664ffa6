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
  input logic            i_comp_full
);

  localparam int unsigned SLOTS     = MAX_JOBS;
  localparam int unsigned DONE_WAIT = 6;
  localparam int unsigned LOAD_WAIT = 8;

  // the queue as the specification describes it
  job_t       tail_r;
  job_t       head_r;
  job_t       fe_next_r;
  logic [4:0] live_count_r;
  logic [SLOTS-1:0] live_r;
  logic [SLOTS-1:0] started_r;
  logic [SLOTS-1:0] left_r;
  logic [SLOTS-1:0] finished_r;
  tag_t       tag_r[SLOTS];
  stream_t    stream_r[SLOTS];
  logic       commit;
  logic       fe_pop;
  logic       info_ends;

  assign commit    = i_commit && !o_full;
  assign fe_pop    = o_fe_job_valid && i_fe_job_ready;
  assign info_ends = i_pic_info.status == DONE_NO_PICTURE || i_pic_info.status == DONE_SKIPPED;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r       <= '0;
      head_r       <= '0;
      fe_next_r    <= '0;
      live_count_r <= '0;
      live_r       <= '0;
      started_r    <= '0;
      left_r       <= '0;
      finished_r   <= '0;
    end else begin
      live_count_r <= live_count_r + 5'(commit) - 5'(o_job_done_valid);
      if (o_job_done_valid) begin
        head_r             <= head_r + 1'b1;
        live_r[o_job_done] <= 1'b0;
      end
      if (commit) begin
        tail_r             <= tail_r + 1'b1;
        live_r[tail_r]     <= 1'b1;
        started_r[tail_r]  <= 1'b0;
        left_r[tail_r]     <= 1'b0;
        finished_r[tail_r] <= 1'b0;
        tag_r[tail_r]      <= i_commit_rec.tag;
        stream_r[tail_r]   <= i_commit_rec.stream;
      end
      if (fe_pop) begin
        fe_next_r               <= fe_next_r + 1'b1;
        started_r[o_fe_job.job] <= 1'b1;
      end
      if (i_progress_valid && i_progress_pic_end) begin
        left_r[i_progress_job] <= 1'b1;
      end
      if (i_pic_info_valid && info_ends) begin
        left_r[i_pic_info.job]     <= 1'b1;
        finished_r[i_pic_info.job] <= 1'b1;
      end
      if (i_pic_done_valid) begin
        finished_r[i_pic_done] <= 1'b1;
      end
    end
  end

  // waits that must end
  logic [3:0] done_wait_r;
  logic [3:0] load_wait_r;
  logic       done_due;
  logic       load_due;

  assign done_due = live_r[head_r] && finished_r[head_r] && !i_comp_full;
  assign load_due = i_enable && !o_fe_job_valid && fe_next_r != tail_r && live_r[fe_next_r] && !started_r[fe_next_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_job_done_valid) begin
      done_wait_r <= '0;
    end else if (done_due && done_wait_r != '1) begin
      done_wait_r <= done_wait_r + 1'b1;
    end
    if (!i_rst_n || !load_due) begin
      load_wait_r <= '0;
    end else if (load_wait_r != '1) begin
      load_wait_r <= load_wait_r + 1'b1;
    end
  end

  // refused only when 16 jobs are held
  a_room: assert property (@(posedge i_clk) disable iff (!i_rst_n) o_full |-> live_count_r == 5'(SLOTS));
  a_no_overwrite: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit |-> !live_r[tail_r] || (o_job_done_valid && o_job_done == tail_r));

  // to the front end once each, in commit order, with its own record
  a_fe_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fe_pop |-> o_fe_job.job == fe_next_r && live_r[fe_next_r] && !started_r[fe_next_r]);
  a_fe_record: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fe_pop |-> o_fe_job.rec.tag == tag_r[fe_next_r] && o_fe_job.rec.stream == stream_r[fe_next_r]);
  a_load_wait: assert property (@(posedge i_clk) disable iff (!i_rst_n) load_wait_r <= 4'(LOAD_WAIT));

  // completes once, oldest first, after it finished, and under its own identity
  a_done_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_done_valid |-> o_job_done == head_r && live_r[head_r] && finished_r[head_r]);
  a_done_record: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_done_valid |-> o_comp_record[31:16] == tag_r[head_r] && o_comp_record[7:4] == stream_r[head_r]);
  a_push_with_done: assert property (@(posedge i_clk) disable iff (!i_rst_n) o_comp_push == o_job_done_valid);
  a_done_wait: assert property (@(posedge i_clk) disable iff (!i_rst_n) done_wait_r <= 4'(DONE_WAIT));

endmodule

bind nv_ctl_jobs nv_ctl_jobs_sva u_jobs_sva (.*);
