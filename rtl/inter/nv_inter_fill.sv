module nv_inter_fill
  import nv_pkg::*;
  import nv_inter_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_miss_valid,
  output logic                          o_miss_ready,
  input  miss_t                         i_miss,
  output logic                          o_req_valid,
  input  logic                          i_req_ready,
  output nv_axi_pkg::mem_rd_req_t       o_req,
  input  logic                          i_data_valid,
  input  nv_axi_pkg::mem_rd_data_t      i_data,
  input  watermark_t                    i_wm,
  output logic                          o_fill_done,
  output logic [LINE_W-1:0]             o_fill_line,
  output logic                          o_fill_error,
  input  logic [MAX_JOBS-1:0]           i_fill_waiting,
  input  logic [1:0]                    i_rd_en_even,
  input  logic [1:0]                    i_rd_en_odd,
  input  logic [1:0][BANK_ADDR_W-1:0]   i_rd_addr_even,
  input  logic [1:0][BANK_ADDR_W-1:0]   i_rd_addr_odd,
  output logic [1:0][255:0]             o_rd_even,
  output logic [1:0][255:0]             o_rd_odd,
  output logic                          o_err_valid,
  output err_event_t                    o_err,
  output logic                          o_idle
);

  // misses wait for the watermark and a credit of one reference ID
  logic  miss_valid;
  logic  miss_pop;
  miss_t miss_head;

  nv_fifo #(
    .WIDTH($bits(miss_t)),
    .DEPTH(4)
  ) u_miss (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(i_miss_valid),
    .o_push_ready(o_miss_ready),
    .i_push_data(i_miss),
    .o_pop_valid(miss_valid),
    .i_pop_ready(miss_pop),
    .o_pop_data(miss_head),
    .o_count()
  );

  logic                         wm_block;
  logic [2:0]                   id_pick;
  logic                         id_found;
  logic [2:0]                   id_next_r;
  logic [2:0]                   credits_r [REF_IDS];
  logic [REF_IDS-1:0]           fill_push;
  logic [REF_IDS-1:0]           fill_pop;
  logic [REF_IDS-1:0]           fill_valid;
  fill_t                        fill_head [REF_IDS];
  logic                         req_valid_r;
  nv_axi_pkg::mem_rd_req_t      req_r;
  fill_t                        req_fill;

  // a watermark of a third job may name a picture written ahead of the reference, so the read waits for it
  assign wm_block = miss_head.in_flight && i_wm.active
                    && (i_wm.job == miss_head.ref_job ? (Y_W + 2)'(i_wm.sample_rows) < miss_head.rows_needed
                                                      : i_wm.job != miss_head.job);

  // reads go to the ID after the last one used that has a credit left
  always_comb begin
    id_found = 1'b0;
    id_pick  = '0;
    for (int k = REF_IDS - 1; k >= 0; k--) begin
      logic [2:0] id;
      id = id_next_r + 3'(k);
      if (credits_r[id] != 3'(ID_CREDITS)) begin
        id_found = 1'b1;
        id_pick  = id;
      end
    end
  end

  assign miss_pop = miss_valid && !wm_block && id_found && (!req_valid_r || i_req_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      id_next_r   <= '0;
    end else begin
      if (miss_pop) begin
        req_valid_r <= 1'b1;
        id_next_r   <= id_pick + 1'b1;
      end else if (i_req_ready) begin
        req_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (miss_pop) begin
      req_r.job    <= miss_head.job;
      req_r.sub_id <= id_pick;
      req_r.addr   <= nv_axi_pkg::axi_addr_t'(miss_head.addr);
      req_r.len    <= 4'd7;
    end
  end

  assign o_req_valid = req_valid_r;
  assign o_req       = req_r;

  // a read takes its credit when it is queued for the bus and returns it with its last beat
  always_comb begin
    req_fill.line       = miss_head.line;
    req_fill.slice_addr = miss_head.slice_addr;
    req_fill.ctb_addr   = miss_head.ctb_addr;
  end

  logic [2:0] beat_r [REF_IDS];
  logic       err_seen_r [REF_IDS];

  for (genvar g = 0; g < REF_IDS; g++) begin : g_id
    assign fill_push[g] = miss_pop && id_pick == 3'(g);
    assign fill_pop[g]  = i_data_valid && i_data.sub_id == 3'(g) && i_data.last;

    nv_fifo #(
      .WIDTH($bits(fill_t)),
      .DEPTH(ID_CREDITS)
    ) u_fill (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(fill_push[g]),
      .o_push_ready(),
      .i_push_data(req_fill),
      .o_pop_valid(fill_valid[g]),
      .i_pop_ready(fill_pop[g]),
      .o_pop_data(fill_head[g]),
      .o_count()
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        credits_r[g]  <= '0;
        beat_r[g]     <= '0;
        err_seen_r[g] <= 1'b0;
      end else begin
        credits_r[g] <= credits_r[g] + 3'(fill_push[g]) - 3'(fill_pop[g]);
        if (i_data_valid && i_data.sub_id == 3'(g)) begin
          beat_r[g]     <= i_data.last ? '0 : beat_r[g] + 1'b1;
          err_seen_r[g] <= !i_data.last && (err_seen_r[g] || i_data.error);
        end
      end
    end
  end

  // fill writes, an errored beat as zeros
  logic              wr_valid_r;
  logic [1:0]        wr_bank_r;
  logic [BANK_ADDR_W-1:0] wr_addr_r;
  logic [255:0]      wr_data_r;
  logic              wr_last_r;
  logic              wr_error_r;
  logic [LINE_W-1:0] wr_line_r;
  fill_t             wr_fill_r;
  fill_t             data_fill;

  assign data_fill = fill_head[i_data.sub_id];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      wr_last_r  <= 1'b0;
    end else begin
      wr_valid_r <= i_data_valid;
      wr_last_r  <= i_data_valid && i_data.last;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_bank_r  <= {data_fill.line[LINE_W-1], data_fill.line[WAY_W]};
    wr_addr_r  <= bank_word(data_fill.line[PLINE_W-1:0], beat_r[i_data.sub_id]);
    wr_data_r  <= i_data.error ? '0 : i_data.data;
    wr_error_r <= i_data.error || err_seen_r[i_data.sub_id];
    wr_line_r  <= data_fill.line;
    wr_fill_r  <= data_fill;
  end

  assign o_fill_done  = wr_valid_r && wr_last_r;
  assign o_fill_line  = wr_line_r;
  assign o_fill_error = wr_error_r;

  for (genvar b = 0; b < 4; b++) begin : g_bank
    logic [BANK_ADDR_W-1:0] rd_addr;
    logic [255:0]           rd_data;
    assign rd_addr = b[0] ? i_rd_addr_odd[b / 2] : i_rd_addr_even[b / 2];

    nv_ram_1r1w #(
      .WIDTH(256),
      .DEPTH(BANK_WORDS)
    ) u_bank (
      .i_clk(i_clk),
      .i_rd_en(b[0] ? i_rd_en_odd[b / 2] : i_rd_en_even[b / 2]),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en(wr_valid_r && wr_bank_r == 2'(b)),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(wr_data_r)
    );

    if (b[0]) begin : g_odd
      assign o_rd_odd[b / 2] = rd_data;
    end else begin : g_even
      assign o_rd_even[b / 2] = rd_data;
    end
  end

  // one BUS event per errored fill and picture waiting for it, at the position of the block that missed
  typedef struct packed {
    logic [MAX_JOBS-1:0] jobs;
    ctb_addr_t           slice_addr;
    ctb_addr_t           ctb_addr;
  } bus_error_t;

  logic                err_q_push;
  logic                err_q_ready;
  logic                err_q_valid;
  logic                err_q_pop;
  bus_error_t          err_q_data;
  bus_error_t          err_q_head;
  logic [MAX_JOBS-1:0] err_left_r;
  logic                err_busy_r;
  job_t                err_job;
  logic                err_valid_r;
  err_event_t          err_r;

  assign err_q_push = o_fill_done && o_fill_error;
  assign err_q_data = '{jobs: i_fill_waiting, slice_addr: wr_fill_r.slice_addr, ctb_addr: wr_fill_r.ctb_addr};

  nv_fifo #(
    .WIDTH($bits(bus_error_t)),
    .DEPTH(4)
  ) u_err_q (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(err_q_push),
    .o_push_ready(err_q_ready),
    .i_push_data(err_q_data),
    .o_pop_valid(err_q_valid),
    .i_pop_ready(err_q_pop),
    .o_pop_data(err_q_head),
    .o_count()
  );

  always_comb begin
    err_job = '0;
    for (int k = MAX_JOBS - 1; k >= 0; k--) begin
      if (err_left_r[k]) begin
        err_job = job_t'(k);
      end
    end
  end

  assign err_q_pop = err_q_valid && !err_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_busy_r  <= 1'b0;
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= err_busy_r && err_left_r != '0;
      if (err_q_pop) begin
        err_busy_r <= 1'b1;
      end else if (err_busy_r && (err_left_r & (err_left_r - 1'b1)) == '0) begin
        err_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_q_pop) begin
      err_left_r       <= err_q_head.jobs;
      err_r            <= '0;
      err_r.err_class  <= ERR_BUS;
      err_r.slice_addr <= err_q_head.slice_addr;
      err_r.ctb_addr   <= err_q_head.ctb_addr;
    end else if (err_busy_r) begin
      err_left_r[err_job] <= 1'b0;
      err_r.job           <= err_job;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

  logic any_credit;

  always_comb begin
    any_credit = 1'b0;
    for (int g = 0; g < REF_IDS; g++) begin
      any_credit |= credits_r[g] != '0;
    end
  end

  assign o_idle = !miss_valid && !req_valid_r && !any_credit && !wr_valid_r;

  logic unused_bits;
  assign unused_bits = ^{i_wm.mf_rows, fill_valid, wr_fill_r.line, i_data.sub_id};

`ifndef SYNTHESIS
  property p_fill_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_data_valid |-> fill_valid[i_data.sub_id];
  endproperty
  assert property (p_fill_expected);

  // errored fills are rare and take at least eight cycles each, so the event queue never overflows
  property p_error_queue;
    @(posedge i_clk) disable iff (!i_rst_n) err_q_push |-> err_q_ready;
  endproperty
  assert property (p_error_queue);

  property p_credit_bound;
    @(posedge i_clk) disable iff (!i_rst_n) miss_pop |-> credits_r[id_pick] < 3'(ID_CREDITS);
  endproperty
  assert property (p_credit_bound);
`endif

endmodule
