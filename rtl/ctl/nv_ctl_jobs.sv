module nv_ctl_jobs (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input logic [31:0] i_job_limit,
    input logic i_commit,
    input nv_pkg::job_rec_t i_commit_rec,
    input nv_pkg::addr_t i_commit_context,
    output logic [4:0] o_count,
    output logic o_full,
    output logic o_busy,
    output logic o_fe_job_valid,
    input logic i_fe_job_ready,
    output nv_pkg::job_start_t o_fe_job,
    output logic o_hdr_job_valid,
    input logic i_hdr_job_ready,
    output nv_pkg::job_start_t o_hdr_job,
    output logic o_bounds_valid,
    output nv_axi_pkg::job_bounds_t o_bounds,
    output nv_pkg::job_t o_bounds_job,
    output logic o_kill_valid,
    output nv_pkg::job_t o_kill,
    output logic o_expire_valid,
    output nv_pkg::job_t o_expire_job,
    input logic i_progress_valid,
    input nv_pkg::job_t i_progress_job,
    input logic i_progress_concealed,
    input logic i_progress_pic_end,
    input logic i_pic_info_valid,
    input nv_pkg::pic_info_t i_pic_info,
    input logic i_hdr_poc_valid,
    input nv_pkg::hdr_poc_t i_hdr_poc,
    input logic i_pic_done_valid,
    input nv_pkg::job_t i_pic_done,
    input nv_pkg::err_add_t [nv_pkg::MAX_JOBS-1:0] i_err_add,
    input logic [nv_pkg::MAX_JOBS-1:0] i_err_busy,
    input logic [nv_pkg::MAX_JOBS-1:0] i_err_bus,
    output logic o_job_done_valid,
    output nv_pkg::job_t o_job_done,
    output logic o_job_done_damaged,
    output logic o_fe_active,
    output nv_pkg::job_t o_fe_job_current,
    output nv_pkg::stream_t [nv_pkg::MAX_JOBS-1:0] o_slot_stream,
    output nv_pkg::tag_t [nv_pkg::MAX_JOBS-1:0] o_slot_tag,
    output nv_pkg::poc_t [nv_pkg::MAX_JOBS-1:0] o_slot_poc,
    output logic o_comp_push,
    output logic [8*32-1:0] o_comp_record,
    input logic i_comp_full
);
  import nv_pkg::*;
  import nv_axi_pkg::*;

  localparam int unsigned SLOTS = MAX_JOBS;
  localparam int unsigned SLOT_PTR_W = $clog2(SLOTS);
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);
  localparam logic [AXI_ADDR_W-1:0] CONTEXT_BYTES = 40'h3_0000;

  typedef struct packed {
    addr_t    context_base;
    job_rec_t rec;
  } queued_t;

  typedef struct packed {
    logic [31:0] cycles;
    logic [31:0] active;
  } stamp_t;

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_FE,
    LOAD_FE_ADD,
    LOAD_HDR
  } load_state_e;

  typedef enum logic [0:0] {
    COMP_IDLE,
    COMP_BUILD
  } comp_state_e;

  // queue pointers in commit order
  job_t head_r;
  job_t tail_r;
  job_t fe_ptr_r;
  job_t hdr_ptr_r;
  job_t fe_cur_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] fe_pending_r;
  logic [COUNT_W-1:0] fe_pending_nxt;
  logic [COUNT_W-1:0] hdr_pending_r;
  logic [COUNT_W-1:0] hdr_pending_nxt;
  logic commit;
  logic complete;

  assign o_full  = count_r == COUNT_W'(SLOTS);
  assign o_count = 5'(count_r);
  assign commit  = i_commit && !o_full;

  // per-slot state
  logic [SLOTS-1:0] started_r;
  logic [SLOTS-1:0] fe_done_r;
  logic [SLOTS-1:0] finished_r;
  logic [SLOTS-1:0] expired_r;
  logic [SLOTS-1:0] killed_r;
  logic [SLOTS-1:0] info_seen_r;
  logic [SLOTS-1:0] bus_seen_r;
  stream_t [SLOTS-1:0] stream_r;
  tag_t [SLOTS-1:0] tag_r;
  poc_t [SLOTS-1:0] poc_r;
  logic [15:0] err_count_r[SLOTS];
  logic [15:0] conceal_count_r[SLOTS];

  assign o_slot_stream = stream_r;
  assign o_slot_tag    = tag_r;
  assign o_slot_poc    = poc_r;
  assign o_busy        = (started_r & ~finished_r) != '0;

  // job records
  logic rec_read;
  job_t rec_read_slot;
  queued_t rec_data;
  queued_t commit_entry;

  assign commit_entry.context_base = i_commit_context;
  assign commit_entry.rec          = i_commit_rec;

  nv_ram_1r1w #(
      .WIDTH($bits(queued_t)),
      .DEPTH(SLOTS)
  ) u_records (
      .i_clk(i_clk),
      .i_rd_en(rec_read),
      .i_rd_addr(rec_read_slot),
      .o_rd_data(rec_data),
      .i_wr_en(commit),
      .i_wr_addr(tail_r),
      .i_wr_data(commit_entry)
  );

  // record loading and bounds
  load_state_e load_state_r;
  load_state_e load_state_nxt;
  logic fe_valid_r;
  logic hdr_valid_r;
  job_start_t fe_job_r;
  job_start_t hdr_job_r;
  logic fe_pop;
  logic hdr_pop;
  logic fe_load_done;
  logic hdr_load_done;
  logic fe_wants;
  logic hdr_wants;

  assign fe_pop    = fe_valid_r && i_fe_job_ready;
  assign hdr_pop   = hdr_valid_r && i_hdr_job_ready;
  assign fe_wants  = i_enable && !fe_valid_r && fe_pending_r != '0;
  assign hdr_wants = !hdr_valid_r && hdr_pending_r != '0;

  always_comb begin
    load_state_nxt = load_state_r;
    rec_read       = 1'b0;
    rec_read_slot  = fe_ptr_r;
    fe_load_done   = 1'b0;
    hdr_load_done  = 1'b0;
    case (load_state_r)
      LOAD_IDLE: begin
        if (fe_wants) begin
          rec_read       = 1'b1;
          load_state_nxt = LOAD_FE;
        end else if (hdr_wants) begin
          rec_read       = 1'b1;
          rec_read_slot  = hdr_ptr_r;
          load_state_nxt = LOAD_HDR;
        end
      end
      LOAD_FE: begin
        load_state_nxt = LOAD_FE_ADD;
      end
      LOAD_FE_ADD: begin
        fe_load_done   = 1'b1;
        load_state_nxt = LOAD_IDLE;
      end
      default: begin
        hdr_load_done  = 1'b1;
        load_state_nxt = LOAD_IDLE;
      end
    endcase
  end

  // buffer sizes: products in the first stage, window ends in the second
  logic [31:0] luma_bytes_r;
  logic [31:0] chroma_bytes_r;
  logic [31:0] mf_bytes_r;
  logic [32:0] ref_bytes_r;
  logic [16:0] chroma_rows;
  logic [10:0] mf_cols;
  logic [10:0] mf_rows;
  logic [21:0] mf_blocks;
  queued_t loaded_r;
  logic bounds_valid_r;
  job_bounds_t bounds_r;
  job_t bounds_job_r;
  addr_t context_lo;

  // the motion field window allows 16 bytes per 16x16 of the largest picture, in whole 64x64 areas
  assign chroma_rows = ({1'b0, rec_data.rec.max_height} + 17'd1) >> 1;
  assign mf_cols     = 11'(({1'b0, rec_data.rec.max_width} + 17'd63) >> 6);
  assign mf_rows     = 11'(({1'b0, rec_data.rec.max_height} + 17'd63) >> 6);
  assign mf_blocks   = 22'(mf_cols) * 22'(mf_rows);
  assign context_lo  = {loaded_r.context_base[ADDR_W-1:12], 12'd0};

  always_ff @(posedge i_clk) begin
    if (load_state_r == LOAD_FE) begin
      loaded_r       <= rec_data;
      luma_bytes_r   <= 32'(rec_data.rec.pitch) * 32'(rec_data.rec.max_height);
      chroma_bytes_r <= 32'(rec_data.rec.pitch) * 32'(chroma_rows);
      mf_bytes_r     <= 32'({mf_blocks, 8'd0});
      ref_bytes_r    <= {1'b0, rec_data.rec.ref_luma_size} + {1'b0, rec_data.rec.ref_chroma_size};
    end
    if (fe_load_done) begin
      bounds_r.luma_lo      <= loaded_r.rec.luma_base;
      bounds_r.luma_hi      <= loaded_r.rec.luma_base + ADDR_W'(luma_bytes_r);
      bounds_r.chroma_lo    <= loaded_r.rec.chroma_base;
      bounds_r.chroma_hi    <= loaded_r.rec.chroma_base + ADDR_W'(chroma_bytes_r);
      bounds_r.ref_lo       <= loaded_r.rec.ref_base;
      bounds_r.ref_hi       <= loaded_r.rec.ref_base + ADDR_W'(ref_bytes_r);
      bounds_r.mf_lo        <= loaded_r.rec.mf_base;
      bounds_r.mf_hi        <= loaded_r.rec.mf_base + ADDR_W'(mf_bytes_r);
      bounds_r.context_lo   <= context_lo;
      bounds_r.context_hi   <= context_lo + CONTEXT_BYTES;
      bounds_job_r          <= fe_ptr_r;
      fe_job_r.job          <= fe_ptr_r;
      fe_job_r.rec          <= loaded_r.rec;
      fe_job_r.context_base <= context_lo;
    end
    if (hdr_load_done) begin
      hdr_job_r.job          <= hdr_ptr_r;
      hdr_job_r.rec          <= rec_data.rec;
      hdr_job_r.context_base <= {rec_data.context_base[ADDR_W-1:12], 12'd0};
    end
  end

  assign o_fe_job_valid  = fe_valid_r;
  assign o_fe_job        = fe_job_r;
  assign o_hdr_job_valid = hdr_valid_r;
  assign o_hdr_job       = hdr_job_r;
  assign o_bounds_valid  = bounds_valid_r;
  assign o_bounds        = bounds_r;
  assign o_bounds_job    = bounds_job_r;

  always_comb begin
    fe_pending_nxt  = fe_pending_r;
    hdr_pending_nxt = hdr_pending_r;
    if (commit && !fe_load_done) begin
      fe_pending_nxt = fe_pending_r + 1'b1;
    end else if (fe_load_done && !commit) begin
      fe_pending_nxt = fe_pending_r - 1'b1;
    end
    if (fe_pop && !hdr_load_done) begin
      hdr_pending_nxt = hdr_pending_r + 1'b1;
    end else if (hdr_load_done && !fe_pop) begin
      hdr_pending_nxt = hdr_pending_r - 1'b1;
    end
  end

  // cycle stamps: real cycles and cycles outside completion waits
  logic [31:0] cycles_r;
  logic [31:0] active_r;
  logic comp_stall;
  stamp_t stamp_now;
  stamp_t stamp_data;
  logic stamp_read;
  job_t stamp_read_slot;

  assign stamp_now.cycles = cycles_r;
  assign stamp_now.active = active_r;

  nv_ram_1r1w #(
      .WIDTH($bits(stamp_t)),
      .DEPTH(SLOTS)
  ) u_stamps (
      .i_clk(i_clk),
      .i_rd_en(stamp_read),
      .i_rd_addr(stamp_read_slot),
      .o_rd_data(stamp_data),
      .i_wr_en(fe_pop),
      .i_wr_addr(fe_job_r.job),
      .i_wr_data(stamp_now)
  );

  // completion in commit order
  logic expire_valid_r;
  job_t expire_job_r;
  comp_state_e comp_state_r;
  logic comp_start;
  logic comp_push_r;
  pic_info_t info_data;

  assign comp_stall = count_r != '0 && finished_r[head_r] && i_comp_full;
  // the previous record is still on its way into the FIFO while comp_push_r is set. A finished job also waits
  // for its events in flight and for a job-limit expiry on its way to the error manager, so its record counts
  // them all.
  assign comp_start = comp_state_r == COMP_IDLE && count_r != '0 && finished_r[head_r] && !i_comp_full
                      && !comp_push_r && !(fe_pop && fe_job_r.job == head_r)
                      && !(i_pic_info_valid && i_pic_info.job == head_r) && !i_err_busy[head_r]
                      && !(expire_valid_r && expire_job_r == head_r);
  assign complete = comp_state_r == COMP_BUILD;

  nv_ram_1r1w #(
      .WIDTH($bits(pic_info_t)),
      .DEPTH(SLOTS)
  ) u_info (
      .i_clk(i_clk),
      .i_rd_en(comp_start),
      .i_rd_addr(head_r),
      .o_rd_data(info_data),
      .i_wr_en(i_pic_info_valid),
      .i_wr_addr(i_pic_info.job),
      .i_wr_data(i_pic_info)
  );

  // job limit: one slot checked a cycle, the completion read takes precedence
  job_t check_slot_r;
  logic check1_valid_r;
  job_t check1_slot_r;
  logic check2_valid_r;
  job_t check2_slot_r;
  logic [31:0] elapsed_r;
  logic check_issue;
  logic expire;

  assign check_issue = !comp_start && !(fe_pop && fe_job_r.job == check_slot_r);
  assign stamp_read = comp_start || check_issue;
  assign stamp_read_slot = comp_start ? head_r : check_slot_r;
  assign expire = check2_valid_r && started_r[check2_slot_r] && !finished_r[check2_slot_r]
                  && !expired_r[check2_slot_r] && i_job_limit != '0 && elapsed_r >= i_job_limit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_slot_r   <= '0;
      check1_valid_r <= 1'b0;
      check2_valid_r <= 1'b0;
    end else begin
      if (check_issue) begin
        check_slot_r <= check_slot_r + 1'b1;
      end
      // a slot started while its stamp was in flight is checked again next round
      check1_valid_r <= check_issue;
      check2_valid_r <= check1_valid_r && !(fe_pop && fe_job_r.job == check1_slot_r);
    end
  end

  always_ff @(posedge i_clk) begin
    check1_slot_r <= check_slot_r;
    check2_slot_r <= check1_slot_r;
    elapsed_r     <= active_r - stamp_data.active;
  end

  logic kill_valid_r;
  job_t kill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_valid_r   <= 1'b0;
      expire_valid_r <= 1'b0;
    end else begin
      kill_valid_r   <= expire && !fe_done_r[check2_slot_r];
      expire_valid_r <= expire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (expire) begin
      kill_r       <= check2_slot_r;
      expire_job_r <= check2_slot_r;
    end
  end

  assign o_kill_valid   = kill_valid_r;
  assign o_kill         = kill_r;
  assign o_expire_valid = expire_valid_r;
  assign o_expire_job   = expire_job_r;

  // completion record
  logic [31:0] record[8];
  done_status_e status;
  logic damaged;
  pic_info_t info;
  // damaged flag of the last job completed in each slot. A reference in flight completes before its users.
  logic [MAX_JOBS-1:0] slot_damaged_r;

  assign info = info_seen_r[head_r] ? info_data : '0;
  assign status = killed_r[head_r] ? DONE_ABORTED : info.status;
  // a bus error fed the decode zeros or left the picture, its copy or its motion field unknown in memory
  assign damaged = conceal_count_r[head_r] != '0 || bus_seen_r[head_r] || info.uses_damaged_ref
                   || (info.ref_jobs & slot_damaged_r) != '0;

  always_comb begin
    record[0] = {tag_r[head_r], 8'd0, stream_r[head_r], damaged, status, 1'b1};
    record[1] = info.poc;
    record[2] = {
      info.release_mask,
      info.max_dec_pic_buffering_minus1,
      info.max_num_reorder,
      info.not_stored,
      info.no_output_of_prior_pics,
      info.irap,
      info.pic_output_flag,
      info.dpb_slot
    };
    record[3] = info.max_latency_increase_plus1;
    record[4] = {info.conf_right, info.conf_left};
    record[5] = {info.conf_bottom, info.conf_top};
    record[6] = {conceal_count_r[head_r], err_count_r[head_r]};
    record[7] = cycles_r - stamp_data.cycles;
  end

  logic [8*32-1:0] comp_record_r;
  logic job_done_valid_r;
  job_t job_done_r;
  logic job_done_damaged_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_push_r      <= 1'b0;
      job_done_valid_r <= 1'b0;
      slot_damaged_r   <= '0;
    end else begin
      comp_push_r      <= complete;
      job_done_valid_r <= complete;
      if (complete) begin
        slot_damaged_r[head_r] <= damaged;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (complete) begin
      comp_record_r <= {
        record[7], record[6], record[5], record[4], record[3], record[2], record[1], record[0]
      };
      job_done_r <= head_r;
      job_done_damaged_r <= damaged;
    end
  end

  assign o_comp_push        = comp_push_r;
  assign o_comp_record      = comp_record_r;
  assign o_job_done_valid   = job_done_valid_r;
  assign o_job_done         = job_done_r;
  assign o_job_done_damaged = job_done_damaged_r;

  // oldest job still in the front end
  assign o_fe_active        = started_r[fe_cur_r] && !fe_done_r[fe_cur_r];
  assign o_fe_job_current   = fe_cur_r;

  // sequential state
  always_comb begin
    count_nxt = count_r;
    if (commit && !complete) begin
      count_nxt = count_r + 1'b1;
    end else if (complete && !commit) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r         <= '0;
      tail_r         <= '0;
      fe_ptr_r       <= '0;
      hdr_ptr_r      <= '0;
      fe_cur_r       <= '0;
      count_r        <= '0;
      fe_pending_r   <= '0;
      hdr_pending_r  <= '0;
      load_state_r   <= LOAD_IDLE;
      fe_valid_r     <= 1'b0;
      hdr_valid_r    <= 1'b0;
      bounds_valid_r <= 1'b0;
      comp_state_r   <= COMP_IDLE;
      cycles_r       <= '0;
      active_r       <= '0;
      started_r      <= '0;
      fe_done_r      <= '0;
      finished_r     <= '0;
      expired_r      <= '0;
      killed_r       <= '0;
      info_seen_r    <= '0;
      bus_seen_r     <= '0;
    end else begin
      count_r       <= count_nxt;
      fe_pending_r  <= fe_pending_nxt;
      hdr_pending_r <= hdr_pending_nxt;
      load_state_r  <= load_state_nxt;
      cycles_r      <= cycles_r + 1'b1;
      if (!comp_stall) begin
        active_r <= active_r + 1'b1;
      end
      if (commit) begin
        tail_r <= tail_r + 1'b1;
      end

      bounds_valid_r <= fe_load_done;
      if (fe_load_done) begin
        fe_valid_r <= 1'b1;
        fe_ptr_r   <= fe_ptr_r + 1'b1;
      end else if (fe_pop) begin
        fe_valid_r <= 1'b0;
      end
      if (hdr_load_done) begin
        hdr_valid_r <= 1'b1;
        hdr_ptr_r   <= hdr_ptr_r + 1'b1;
      end else if (hdr_pop) begin
        hdr_valid_r <= 1'b0;
      end

      if (started_r[fe_cur_r] && fe_done_r[fe_cur_r]) begin
        fe_cur_r <= fe_cur_r + 1'b1;
      end

      case (comp_state_r)
        COMP_IDLE: begin
          if (comp_start) begin
            comp_state_r <= COMP_BUILD;
          end
        end
        default: begin
          comp_state_r <= COMP_IDLE;
          head_r       <= head_r + 1'b1;
        end
      endcase

      // flag updates
      if (fe_pop) begin
        started_r[fe_job_r.job] <= 1'b1;
      end
      if (i_progress_valid && i_progress_pic_end) begin
        fe_done_r[i_progress_job] <= 1'b1;
      end
      if (i_pic_info_valid) begin
        info_seen_r[i_pic_info.job] <= 1'b1;
        if (i_pic_info.status == DONE_NO_PICTURE || i_pic_info.status == DONE_SKIPPED) begin
          fe_done_r[i_pic_info.job]  <= 1'b1;
          finished_r[i_pic_info.job] <= 1'b1;
        end
      end
      if (i_pic_done_valid) begin
        finished_r[i_pic_done] <= 1'b1;
      end
      // only a job still in the front end is ended, and one in the back end completes as decoded
      if (expire) begin
        expired_r[check2_slot_r] <= 1'b1;
        killed_r[check2_slot_r]  <= !fe_done_r[check2_slot_r];
      end
      if (complete) begin
        started_r[head_r]  <= 1'b0;
        finished_r[head_r] <= 1'b0;
      end
      bus_seen_r <= bus_seen_r | i_err_bus;
      if (commit) begin
        started_r[tail_r]   <= 1'b0;
        fe_done_r[tail_r]   <= 1'b0;
        finished_r[tail_r]  <= 1'b0;
        expired_r[tail_r]   <= 1'b0;
        killed_r[tail_r]    <= 1'b0;
        info_seen_r[tail_r] <= 1'b0;
        bus_seen_r[tail_r]  <= 1'b0;
      end
    end
  end

  // per-slot identity and counts
  logic [16:0] err_sum[SLOTS];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      err_sum[s] = {1'b0, err_count_r[s]} + 17'(i_err_add[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (commit && tail_r == SLOT_PTR_W'(s)) begin
        stream_r[s]        <= i_commit_rec.stream;
        tag_r[s]           <= i_commit_rec.tag;
        poc_r[s]           <= '0;
        err_count_r[s]     <= '0;
        conceal_count_r[s] <= '0;
      end else begin
        // the header's POC serves until pic_info reports the picture, whose POC then stays
        if (i_pic_info_valid && i_pic_info.job == SLOT_PTR_W'(s)) begin
          poc_r[s] <= i_pic_info.poc;
        end else if (i_hdr_poc_valid && i_hdr_poc.job == SLOT_PTR_W'(s) && !info_seen_r[s]) begin
          poc_r[s] <= i_hdr_poc.poc;
        end
        if (i_err_add[s] != '0) begin
          err_count_r[s] <= err_sum[s][16] ? '1 : err_sum[s][15:0];
        end
        if (i_progress_valid && !i_progress_pic_end && i_progress_concealed
            && i_progress_job == SLOT_PTR_W'(s) && conceal_count_r[s] != '1) begin
          conceal_count_r[s] <= conceal_count_r[s] + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  property p_fe_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_fe_job_valid && !i_fe_job_ready) |=> (o_fe_job_valid && $stable(
        o_fe_job
    ));
  endproperty
  assert property (p_fe_stable);

  property p_hdr_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_hdr_job_valid && !i_hdr_job_ready) |=> (o_hdr_job_valid && $stable(
        o_hdr_job
    ));
  endproperty
  assert property (p_hdr_stable);

  property p_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(SLOTS);
  endproperty
  assert property (p_count_bound);

  property p_pending_order;
    @(posedge i_clk) disable iff (!i_rst_n) (fe_pending_r <= count_r) && (hdr_pending_r <= count_r);
  endproperty
  assert property (p_pending_order);

  property p_done_only_started;
    @(posedge i_clk) disable iff (!i_rst_n) i_pic_done_valid |-> started_r[i_pic_done];
  endproperty
  assert property (p_done_only_started);

  property p_info_of_head;
    @(posedge i_clk) disable iff (!i_rst_n) (complete && info_seen_r[head_r]) |-> info.job == head_r;
  endproperty
  assert property (p_info_of_head);

  property p_head_started;
    @(posedge i_clk) disable iff (!i_rst_n) complete |-> started_r[head_r];
  endproperty
  assert property (p_head_started);

  // slots holding a job, from its commit to its completion record
  logic [SLOTS-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      if (complete) begin
        held_r[head_r] <= 1'b0;
      end
      if (commit) begin
        held_r[tail_r] <= 1'b1;
      end
    end
  end

  // no event is counted against a job once its completion record is built, nor against a free slot
  for (genvar s = 0; s < SLOTS; s++) begin : g_count_check
    property p_count_while_held;
      @(posedge i_clk) disable iff (!i_rst_n)
        i_err_add[s] != '0 |-> held_r[s] && !(complete && head_r == SLOT_PTR_W'(s));
    endproperty
    assert property (p_count_while_held);
  end
`endif

endmodule
