module nv_ctl_regs #(
    parameter int unsigned NUM_STREAMS = 16,
    parameter int unsigned MAX_PIC_WIDTH = 4096,
    parameter int unsigned MAX_PIC_HEIGHT = 2176,
    parameter int unsigned MAX_BIT_DEPTH = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_s_axil_awvalid,
    output logic o_s_axil_awready,
    input logic [nv_axi_pkg::LITE_ADDR_W-1:2] i_s_axil_awword,
    input logic i_s_axil_wvalid,
    output logic o_s_axil_wready,
    input logic [nv_axi_pkg::LITE_DATA_W-1:0] i_s_axil_wdata,
    output logic o_s_axil_bvalid,
    input logic i_s_axil_bready,
    output logic [1:0] o_s_axil_bresp,
    input logic i_s_axil_arvalid,
    output logic o_s_axil_arready,
    input logic [nv_axi_pkg::LITE_ADDR_W-1:2] i_s_axil_arword,
    output logic o_s_axil_rvalid,
    input logic i_s_axil_rready,
    output logic [nv_axi_pkg::LITE_DATA_W-1:0] o_s_axil_rdata,
    output logic [1:0] o_s_axil_rresp,
    output logic o_irq,
    output logic o_enable,
    output logic [31:0] o_ctu_limit,
    output logic [31:0] o_job_limit,
    output logic o_commit,
    output nv_pkg::job_rec_t o_commit_rec,
    output nv_pkg::addr_t o_commit_context,
    input logic [4:0] i_queue_count,
    input logic i_queue_full,
    input logic i_busy,
    input logic i_comp_valid,
    input logic [8*32-1:0] i_comp_head,
    input logic [4:0] i_comp_count,
    output logic o_comp_pop,
    input logic i_err_valid,
    input logic [6*32-1:0] i_err_head,
    input logic [6:0] i_err_count,
    output logic o_err_pop,
    input logic [5:0] i_irq_set,
    input logic [4:0] i_err_dropped,
    input logic i_perf_cycle,
    input logic i_perf_ctu,
    input logic [2:0] i_perf_bins,
    input logic i_perf_cabac_busy
);
  import nv_pkg::*;
  import nv_axi_pkg::*;

  localparam logic [31:0] ID_VALUE = 32'h4E56_0100;
  localparam logic [31:0] CTU_LIMIT_RESET = 32'h0003_0D40;
  localparam logic [31:0] JOB_LIMIT_RESET = 32'h0400_0000;
  localparam int unsigned JOB_WORDS = 16;
  localparam int unsigned PERF_COUNTERS = 4;
  localparam int unsigned IRQ_BITS = 6;
  localparam int unsigned IRQ_COMMIT_REFUSED = 3;

  // word offsets
  localparam logic [13:0] A_ID = 14'h000;
  localparam logic [13:0] A_BUILD = 14'h001;
  localparam logic [13:0] A_MAX_SIZE = 14'h002;
  localparam logic [13:0] A_CTRL = 14'h004;
  localparam logic [13:0] A_STATUS = 14'h005;
  localparam logic [13:0] A_IRQ_STATUS = 14'h006;
  localparam logic [13:0] A_IRQ_ENABLE = 14'h007;
  localparam logic [13:0] A_CTU_LIMIT = 14'h008;
  localparam logic [13:0] A_JOB_LIMIT = 14'h009;
  localparam logic [13:0] A_ERR_DROPPED = 14'h00A;
  localparam logic [13:0] A_JOB_W0 = 14'h040;
  localparam logic [13:0] A_JOB_COMMIT = 14'h050;
  localparam logic [13:0] A_CTX_BASE = 14'h080;
  localparam logic [13:0] A_COMP_W0 = 14'h0C0;
  localparam logic [13:0] A_COMP_POP = 14'h0C8;
  localparam logic [13:0] A_ERR_W0 = 14'h100;
  localparam logic [13:0] A_ERR_POP = 14'h108;
  localparam logic [13:0] A_PERF = 14'h140;

  localparam logic [1:0] RESP_OK = 2'b00;
  localparam logic [1:0] RESP_ERR = 2'b10;

  // register state
  logic enable_r;
  logic [IRQ_BITS-1:0] irq_status_r;
  logic [IRQ_BITS-1:0] irq_enable_r;
  logic irq_r;
  logic [31:0] ctu_limit_r;
  logic [31:0] job_limit_r;
  logic [31:0] err_dropped_r;
  logic last_refused_r;
  logic [31:0] job_word_r[JOB_WORDS];
  logic [31:0] ctx_lo_r[NUM_STREAMS];
  logic [7:0] ctx_hi_r[NUM_STREAMS];
  logic [31:0] perf_lo_r[PERF_COUNTERS];
  logic [31:0] perf_hi_r[PERF_COUNTERS];
  logic [31:0] perf_latch_r[PERF_COUNTERS];
  logic perf_carry_r[PERF_COUNTERS];

  // address decode of one word offset
  function automatic logic mapped(input logic [13:0] word);
    if (word <= A_ERR_DROPPED && word != 14'h003) return 1'b1;
    if (word >= A_JOB_W0 && word < A_JOB_W0 + 14'(JOB_WORDS)) return 1'b1;
    if (word == A_JOB_COMMIT) return 1'b1;
    if (word >= A_CTX_BASE && word < A_CTX_BASE + 14'(2 * NUM_STREAMS)) return 1'b1;
    if (word >= A_COMP_W0 && word <= A_COMP_POP) return 1'b1;
    if (word >= A_ERR_W0 && word <= A_ERR_POP && word != 14'h106 && word != 14'h107) return 1'b1;
    if (word >= A_PERF && word < A_PERF + 14'(2 * PERF_COUNTERS)) return 1'b1;
    return 1'b0;
  endfunction

  // write channel: address and data are held until both have arrived
  logic aw_full_r;
  logic [13:0] aw_word_r;
  logic w_full_r;
  logic [31:0] w_data_r;
  logic bvalid_r;
  logic [1:0] bresp_r;
  logic write;
  logic [13:0] wword;
  logic [31:0] wdata;

  assign o_s_axil_awready = !aw_full_r && i_rst_n;
  assign o_s_axil_wready = !w_full_r && i_rst_n;
  assign o_s_axil_bvalid = bvalid_r && i_rst_n;
  assign o_s_axil_bresp = bresp_r;
  assign write = aw_full_r && w_full_r && !bvalid_r;
  assign wword = aw_word_r;
  assign wdata = w_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      bvalid_r  <= 1'b0;
    end else begin
      if (i_s_axil_awvalid && o_s_axil_awready) begin
        aw_full_r <= 1'b1;
      end else if (write) begin
        aw_full_r <= 1'b0;
      end
      if (i_s_axil_wvalid && o_s_axil_wready) begin
        w_full_r <= 1'b1;
      end else if (write) begin
        w_full_r <= 1'b0;
      end
      if (write) begin
        bvalid_r <= 1'b1;
      end else if (i_s_axil_bready) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  // a partial strobe is treated as a full write
  always_ff @(posedge i_clk) begin
    if (i_s_axil_awvalid && o_s_axil_awready) begin
      aw_word_r <= i_s_axil_awword;
    end
    if (i_s_axil_wvalid && o_s_axil_wready) begin
      w_data_r <= i_s_axil_wdata;
    end
    if (write) begin
      bresp_r <= mapped(wword) ? RESP_OK : RESP_ERR;
    end
  end

  // write decode
  logic wr_ctrl;
  logic wr_irq_status;
  logic wr_irq_enable;
  logic wr_ctu_limit;
  logic wr_job_limit;
  logic wr_err_dropped;
  logic wr_commit;
  logic [JOB_WORDS-1:0] wr_job_word;
  logic [NUM_STREAMS-1:0] wr_ctx_lo;
  logic [NUM_STREAMS-1:0] wr_ctx_hi;
  logic [PERF_COUNTERS-1:0] wr_perf_lo;
  logic [PERF_COUNTERS-1:0] wr_perf_hi;

  always_comb begin
    wr_ctrl        = write && wword == A_CTRL;
    wr_irq_status  = write && wword == A_IRQ_STATUS;
    wr_irq_enable  = write && wword == A_IRQ_ENABLE;
    wr_ctu_limit   = write && wword == A_CTU_LIMIT;
    wr_job_limit   = write && wword == A_JOB_LIMIT;
    wr_err_dropped = write && wword == A_ERR_DROPPED;
    wr_commit      = write && wword == A_JOB_COMMIT;
    o_comp_pop     = write && wword == A_COMP_POP;
    o_err_pop      = write && wword == A_ERR_POP;
    for (int i = 0; i < JOB_WORDS; i++) begin
      wr_job_word[i] = write && wword == A_JOB_W0 + 14'(i);
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      wr_ctx_lo[s] = write && wword == A_CTX_BASE + 14'(2 * s);
      wr_ctx_hi[s] = write && wword == A_CTX_BASE + 14'(2 * s + 1);
    end
    for (int k = 0; k < PERF_COUNTERS; k++) begin
      wr_perf_lo[k] = write && wword == A_PERF + 14'(2 * k);
      wr_perf_hi[k] = write && wword == A_PERF + 14'(2 * k + 1);
    end
  end

  // job commit: refused when the queue is full, and then nothing changes
  logic refuse;
  assign o_commit                     = wr_commit && !i_queue_full;
  assign refuse                       = wr_commit && i_queue_full;

  assign o_commit_rec.stream          = job_word_r[0][3:0];
  assign o_commit_rec.flags           = job_word_r[0][15:8];
  assign o_commit_rec.tag             = job_word_r[0][31:16];
  assign o_commit_rec.desc_addr       = {job_word_r[2][7:0], job_word_r[1]};
  assign o_commit_rec.luma_base       = {job_word_r[4][7:0], job_word_r[3]};
  assign o_commit_rec.chroma_base     = {job_word_r[6][7:0], job_word_r[5]};
  assign o_commit_rec.mf_base         = {job_word_r[8][7:0], job_word_r[7]};
  assign o_commit_rec.pitch           = job_word_r[9][15:0];
  assign o_commit_rec.max_width       = job_word_r[10][15:0];
  assign o_commit_rec.max_height      = job_word_r[10][31:16];
  assign o_commit_rec.ref_base        = {job_word_r[12][7:0], job_word_r[11]};
  assign o_commit_rec.ref_luma_size   = job_word_r[13];
  assign o_commit_rec.ref_chroma_size = job_word_r[14];

  always_comb begin
    o_commit_context = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (o_commit_rec.stream == STREAM_W'(s)) begin
        o_commit_context = {ctx_hi_r[s], ctx_lo_r[s]};
      end
    end
  end

  // read channel: the word of each register group is taken in the first cycle, the group in the second
  localparam int unsigned GROUPS = 6;
  localparam int unsigned G_CONTROL = 0;
  localparam int unsigned G_JOB = 1;
  localparam int unsigned G_CONTEXT = 2;
  localparam int unsigned G_COMP = 3;
  localparam int unsigned G_ERR = 4;
  localparam int unsigned G_PERF = 5;

  logic ar_full_r;
  logic [13:0] ar_word_r;
  logic read_pending_r;
  logic rvalid_r;
  logic [31:0] rdata_r;
  logic [1:0] rresp_r;
  logic read;
  logic [31:0] group_word[GROUPS];
  logic [GROUPS-1:0] group_hit;
  logic [31:0] group_word_r[GROUPS];
  logic [GROUPS-1:0] group_hit_r;
  logic mapped_r;
  logic [31:0] rdata;
  logic [PERF_COUNTERS-1:0] rd_perf_lo;

  assign o_s_axil_arready = !ar_full_r && i_rst_n;
  assign o_s_axil_rvalid = rvalid_r && i_rst_n;
  assign o_s_axil_rdata = rdata_r;
  assign o_s_axil_rresp = rresp_r;
  assign read = ar_full_r && !read_pending_r && (!rvalid_r || i_s_axil_rready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_full_r      <= 1'b0;
      read_pending_r <= 1'b0;
      rvalid_r       <= 1'b0;
    end else begin
      if (i_s_axil_arvalid && o_s_axil_arready) begin
        ar_full_r <= 1'b1;
      end else if (read) begin
        ar_full_r <= 1'b0;
      end
      read_pending_r <= read;
      if (read_pending_r) begin
        rvalid_r <= 1'b1;
      end else if (i_s_axil_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  logic [31:0] perf_hi_now[PERF_COUNTERS];
  always_comb begin
    for (int k = 0; k < PERF_COUNTERS; k++) begin
      perf_hi_now[k] = perf_hi_r[k] + 32'(perf_carry_r[k]);
    end
  end

  // group words as AND-OR trees on the low address bits
  always_comb begin
    group_hit[G_CONTROL] = ar_word_r <= A_ERR_DROPPED;
    group_hit[G_JOB]     = ar_word_r[13:4] == A_JOB_W0[13:4];
    group_hit[G_CONTEXT] = ar_word_r[13:6] == A_CTX_BASE[13:6];
    group_hit[G_COMP]    = ar_word_r[13:3] == A_COMP_W0[13:3];
    group_hit[G_ERR]     = ar_word_r[13:3] == A_ERR_W0[13:3];
    group_hit[G_PERF]    = ar_word_r[13:3] == A_PERF[13:3];

    case (ar_word_r[3:0])
      A_ID[3:0]: group_word[G_CONTROL] = ID_VALUE;
      A_BUILD[3:0]: group_word[G_CONTROL] = {20'd0, 4'(MAX_BIT_DEPTH), 8'(NUM_STREAMS)};
      A_MAX_SIZE[3:0]: group_word[G_CONTROL] = {16'(MAX_PIC_HEIGHT), 16'(MAX_PIC_WIDTH)};
      A_CTRL[3:0]: group_word[G_CONTROL] = {31'd0, enable_r};
      A_STATUS[3:0]:
      group_word[G_CONTROL] = {
        5'd0,
        i_busy,
        last_refused_r,
        i_queue_full,
        1'b0,
        i_err_count,
        3'd0,
        i_comp_count,
        3'd0,
        i_queue_count
      };
      A_IRQ_STATUS[3:0]: group_word[G_CONTROL] = 32'(irq_status_r);
      A_IRQ_ENABLE[3:0]: group_word[G_CONTROL] = 32'(irq_enable_r);
      A_CTU_LIMIT[3:0]: group_word[G_CONTROL] = ctu_limit_r;
      A_JOB_LIMIT[3:0]: group_word[G_CONTROL] = job_limit_r;
      A_ERR_DROPPED[3:0]: group_word[G_CONTROL] = err_dropped_r;
      default: group_word[G_CONTROL] = '0;
    endcase

    group_word[G_JOB] = '0;
    for (int i = 0; i < JOB_WORDS; i++) begin
      group_word[G_JOB] |= {32{ar_word_r[3:0] == 4'(i)}} & job_word_r[i];
    end

    group_word[G_CONTEXT] = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      group_word[G_CONTEXT] |= {32{ar_word_r[5:0] == 6'(2 * s)}} & ctx_lo_r[s];
      group_word[G_CONTEXT] |= {32{ar_word_r[5:0] == 6'(2 * s + 1)}} & 32'(ctx_hi_r[s]);
    end

    group_word[G_COMP] = '0;
    for (int i = 0; i < 8; i++) begin
      group_word[G_COMP] |= {32{ar_word_r[2:0] == 3'(i) && i_comp_valid}} & i_comp_head[32*i+:32];
    end

    group_word[G_ERR] = '0;
    for (int i = 0; i < 6; i++) begin
      group_word[G_ERR] |= {32{ar_word_r[2:0] == 3'(i) && i_err_valid}} & i_err_head[32*i+:32];
    end

    group_word[G_PERF] = '0;
    rd_perf_lo = '0;
    for (int k = 0; k < PERF_COUNTERS; k++) begin
      group_word[G_PERF] |= {32{ar_word_r[2:0] == 3'(2 * k)}} & perf_lo_r[k];
      group_word[G_PERF] |= {32{ar_word_r[2:0] == 3'(2 * k + 1)}} & perf_latch_r[k];
      rd_perf_lo[k] = read && group_hit[G_PERF] && ar_word_r[2:0] == 3'(2 * k);
    end
  end

  always_comb begin
    rdata = '0;
    for (int g = 0; g < GROUPS; g++) begin
      rdata |= {32{group_hit_r[g]}} & group_word_r[g];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s_axil_arvalid && o_s_axil_arready) begin
      ar_word_r <= i_s_axil_arword;
    end
    if (read) begin
      group_word_r <= group_word;
      group_hit_r  <= group_hit;
      mapped_r     <= mapped(ar_word_r);
    end
    if (read_pending_r) begin
      rdata_r <= mapped_r ? rdata : '0;
      rresp_r <= mapped_r ? RESP_OK : RESP_ERR;
    end
  end

  // control registers
  logic [IRQ_BITS-1:0] irq_set;
  logic [32:0] dropped_sum;

  always_comb begin
    irq_set = i_irq_set;
    irq_set[IRQ_COMMIT_REFUSED] = refuse;
  end

  assign dropped_sum = {1'b0, err_dropped_r} + 33'(i_err_dropped);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r       <= 1'b0;
      irq_status_r   <= '0;
      irq_enable_r   <= '0;
      irq_r          <= 1'b0;
      ctu_limit_r    <= CTU_LIMIT_RESET;
      job_limit_r    <= JOB_LIMIT_RESET;
      err_dropped_r  <= '0;
      last_refused_r <= 1'b0;
    end else begin
      if (wr_ctrl) begin
        enable_r <= wdata[0];
      end
      // a new event wins over the clear of the same bit
      irq_status_r <= (irq_status_r & ~(wr_irq_status ? wdata[IRQ_BITS-1:0] : '0)) | irq_set;
      if (wr_irq_enable) begin
        irq_enable_r <= wdata[IRQ_BITS-1:0];
      end
      irq_r <= (irq_status_r & irq_enable_r) != '0;
      if (wr_ctu_limit) begin
        ctu_limit_r <= wdata;
      end
      if (wr_job_limit) begin
        job_limit_r <= wdata;
      end
      if (wr_err_dropped) begin
        err_dropped_r <= wdata;
      end else if (dropped_sum[32]) begin
        err_dropped_r <= '1;
      end else begin
        err_dropped_r <= dropped_sum[31:0];
      end
      if (wr_commit) begin
        last_refused_r <= i_queue_full;
      end
    end
  end

  // staging and context bases reset to zero as the register map requires
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < JOB_WORDS; i++) begin
        job_word_r[i] <= '0;
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        ctx_lo_r[s] <= '0;
        ctx_hi_r[s] <= '0;
      end
    end else begin
      for (int i = 0; i < JOB_WORDS; i++) begin
        if (wr_job_word[i]) begin
          job_word_r[i] <= wdata;
        end
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (wr_ctx_lo[s]) begin
          ctx_lo_r[s] <= wdata;
        end
        if (wr_ctx_hi[s]) begin
          ctx_hi_r[s] <= wdata[7:0];
        end
      end
    end
  end

  // performance counters: the high half takes the carry one cycle later
  logic [2:0] perf_inc[PERF_COUNTERS];
  assign perf_inc[0] = 3'(i_perf_cycle);
  assign perf_inc[1] = 3'(i_perf_ctu);
  assign perf_inc[2] = i_perf_bins;
  assign perf_inc[3] = 3'(i_perf_cabac_busy);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < PERF_COUNTERS; k++) begin
        perf_lo_r[k]    <= '0;
        perf_hi_r[k]    <= '0;
        perf_latch_r[k] <= '0;
        perf_carry_r[k] <= 1'b0;
      end
    end else begin
      for (int k = 0; k < PERF_COUNTERS; k++) begin
        logic [32:0] sum;
        sum = {1'b0, perf_lo_r[k]} + 33'(perf_inc[k]);
        if (wr_perf_lo[k]) begin
          perf_lo_r[k]    <= wdata;
          perf_carry_r[k] <= 1'b0;
        end else begin
          perf_lo_r[k]    <= sum[31:0];
          perf_carry_r[k] <= sum[32];
        end
        if (wr_perf_hi[k]) begin
          perf_hi_r[k] <= wdata;
        end else begin
          perf_hi_r[k] <= perf_hi_now[k];
        end
        if (rd_perf_lo[k]) begin
          perf_latch_r[k] <= perf_hi_now[k];
        end
      end
    end
  end

  assign o_irq       = irq_r && i_rst_n;
  assign o_enable    = enable_r;
  assign o_ctu_limit = ctu_limit_r;
  assign o_job_limit = job_limit_r;

`ifndef SYNTHESIS
  property p_b_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_s_axil_bvalid && !i_s_axil_bready) |=> (o_s_axil_bvalid && $stable(
        o_s_axil_bresp
    ));
  endproperty
  assert property (p_b_stable);

  property p_r_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_s_axil_rvalid && !i_s_axil_rready) |=> (o_s_axil_rvalid && $stable(
        o_s_axil_rdata
    ) && $stable(
        o_s_axil_rresp
    ));
  endproperty
  assert property (p_r_stable);

  property p_one_commit_outcome;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_commit && refuse);
  endproperty
  assert property (p_one_commit_outcome);
`endif

endmodule
