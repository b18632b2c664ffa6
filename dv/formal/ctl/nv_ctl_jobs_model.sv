module nv_ctl_jobs_model
  import nv_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_enable,
  input  logic                  i_commit,
  input  job_rec_t              i_commit_rec,
  input  logic                  i_fe_pop,
  input  job_t                  i_fe_job,
  input  logic                  i_fe_job_valid,
  input  logic                  i_progress_valid,
  input  job_t                  i_progress_job,
  input  logic                  i_progress_pic_end,
  input  logic                  i_pic_info_valid,
  input  pic_info_t             i_pic_info,
  input  logic                  i_pic_done_valid,
  input  job_t                  i_pic_done,
  input  logic                  i_job_done_valid,
  input  job_t                  i_job_done,
  input  logic                  i_comp_full,
  input  logic [MAX_JOBS-1:0]   i_err_busy,
  output job_t                  o_tail,
  output job_t                  o_head,
  output job_t                  o_fe_next,
  output logic [4:0]            o_live_count,
  output logic [MAX_JOBS-1:0]   o_live,
  output logic [MAX_JOBS-1:0]   o_started,
  output logic [MAX_JOBS-1:0]   o_left,
  output logic [MAX_JOBS-1:0]   o_finished,
  output logic [MAX_JOBS-1:0]   o_info,
  output tag_t                  o_tag [MAX_JOBS],
  output stream_t               o_stream [MAX_JOBS],
  output logic [3:0]            o_done_wait,
  output logic [3:0]            o_load_wait
);

  // the queue as the specification describes it: a ring of slots in commit order
  job_t                tail_r;
  job_t                head_r;
  job_t                fe_next_r;
  logic [4:0]          live_count_r;
  logic [MAX_JOBS-1:0] live_r;
  logic [MAX_JOBS-1:0] started_r;
  logic [MAX_JOBS-1:0] left_r;
  logic [MAX_JOBS-1:0] finished_r;
  logic [MAX_JOBS-1:0] info_r;
  tag_t                tag_r [MAX_JOBS];
  stream_t             stream_r [MAX_JOBS];
  logic                info_ends;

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
      info_r       <= '0;
    end else begin
      live_count_r <= live_count_r + 5'(i_commit) - 5'(i_job_done_valid);
      if (i_job_done_valid) begin
        head_r             <= head_r + 1'b1;
        live_r[i_job_done] <= 1'b0;
      end
      if (i_commit) begin
        tail_r             <= tail_r + 1'b1;
        live_r[tail_r]     <= 1'b1;
        started_r[tail_r]  <= 1'b0;
        left_r[tail_r]     <= 1'b0;
        finished_r[tail_r] <= 1'b0;
        info_r[tail_r]     <= 1'b0;
        tag_r[tail_r]      <= i_commit_rec.tag;
        stream_r[tail_r]   <= i_commit_rec.stream;
      end
      if (i_fe_pop) begin
        fe_next_r           <= fe_next_r + 1'b1;
        started_r[i_fe_job] <= 1'b1;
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

  assign done_due = live_r[head_r] && finished_r[head_r] && !i_comp_full && !i_err_busy[head_r];
  assign load_due = i_enable && !i_fe_job_valid && fe_next_r != tail_r && live_r[fe_next_r] && !started_r[fe_next_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_done_valid) begin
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

  assign o_tail       = tail_r;
  assign o_head       = head_r;
  assign o_fe_next    = fe_next_r;
  assign o_live_count = live_count_r;
  assign o_live       = live_r;
  assign o_started    = started_r;
  assign o_left       = left_r;
  assign o_finished   = finished_r;
  assign o_info       = info_r;
  assign o_tag        = tag_r;
  assign o_stream     = stream_r;
  assign o_done_wait  = done_wait_r;
  assign o_load_wait  = load_wait_r;

endmodule
