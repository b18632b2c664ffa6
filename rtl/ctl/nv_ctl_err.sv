module nv_ctl_err #(
    parameter int unsigned SOURCES = 14,
    parameter int unsigned DEPTH   = 64,
    parameter int unsigned LOST    = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [SOURCES-1:0] i_event_valid,
    input nv_pkg::err_event_t [SOURCES-1:0] i_event,
    input logic [LOST-1:0] i_lost,
    input nv_pkg::job_t [LOST-1:0] i_lost_job,
    input nv_pkg::stream_t [nv_pkg::MAX_JOBS-1:0] i_slot_stream,
    input nv_pkg::tag_t [nv_pkg::MAX_JOBS-1:0] i_slot_tag,
    input nv_pkg::poc_t [nv_pkg::MAX_JOBS-1:0] i_slot_poc,
    input logic i_pop,
    output logic o_head_valid,
    output logic [6*32-1:0] o_head,
    output logic [$clog2(DEPTH+1)-1:0] o_count,
    output logic o_recorded,
    output logic [3:0] o_dropped,
    output nv_pkg::err_add_t [nv_pkg::MAX_JOBS-1:0] o_job_errors,
    output logic [nv_pkg::MAX_JOBS-1:0] o_job_bus,
    output logic [nv_pkg::MAX_JOBS-1:0] o_busy,
    output logic o_fatal
);
  import nv_pkg::*;

  localparam int unsigned SRC_W = $clog2(SOURCES);
  localparam int unsigned QUEUE_DEPTH = 2;

  // a stalled back-end stage means a memory response was lost
  function automatic logic fatal_source(input logic [SRC_W-1:0] source);
    case (int'(source))
      ERR_SRC_AXI, ERR_SRC_MVD, ERR_SRC_ITQ, ERR_SRC_INTER, ERR_SRC_INTRA, ERR_SRC_DBF, ERR_SRC_SAO:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // a short queue per source, the event is dropped and counted when it is full
  logic [SOURCES-1:0] queued_valid;
  logic [SOURCES-1:0] queued_pop;
  logic [SOURCES-1:0] overflow;
  err_event_t [SOURCES-1:0] queued;
  logic [MAX_JOBS-1:0] held[SOURCES];

  for (genvar s = 0; s < SOURCES; s++) begin : g_src
    logic push_ready;
    logic [$clog2(QUEUE_DEPTH+1)-1:0] count;
    logic [$clog2(QUEUE_DEPTH+1)-1:0] fill;
    job_t [QUEUE_DEPTH-1:0] held_job_r;
    job_t [QUEUE_DEPTH-1:0] held_job_nxt;

    assign overflow[s] = i_event_valid[s] && !push_ready;

    // jobs of the queued events, oldest first
    always_comb begin
      held_job_nxt = held_job_r;
      fill         = count;
      if (queued_pop[s]) begin
        held_job_nxt = {job_t'(0), held_job_r[QUEUE_DEPTH-1:1]};
        fill         = count - 1'b1;
      end
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (i_event_valid[s] && push_ready && int'(fill) == i) begin
          held_job_nxt[i] = i_event[s].job;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      held_job_r <= held_job_nxt;
    end

    always_comb begin
      held[s] = '0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (int'(count) > i) begin
          held[s][held_job_r[i]] = 1'b1;
        end
      end
    end

    nv_fifo #(
        .WIDTH($bits(err_event_t)),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_push_valid(i_event_valid[s]),
        .o_push_ready(push_ready),
        .i_push_data(i_event[s]),
        .o_pop_valid(queued_valid[s]),
        .i_pop_ready(queued_pop[s]),
        .o_pop_data(queued[s]),
        .o_count(count)
    );
  end

  // arrival order: one mask of sources a cycle, each entry naming at least one queued event
  localparam int unsigned ORDER_DEPTH = SOURCES * QUEUE_DEPTH;

  logic [SOURCES-1:0] accepted;
  logic order_ready;
  logic order_valid;
  logic order_pop;
  logic [SOURCES-1:0] order_head;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;

  assign accepted = i_event_valid & ~overflow;

  nv_fifo #(
      .WIDTH(SOURCES),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(accepted != '0),
      .o_push_ready(order_ready),
      .i_push_data(accepted),
      .o_pop_valid(order_valid),
      .i_pop_ready(order_pop),
      .o_pop_data(order_head),
      .o_count(order_count)
  );

  // one event a cycle: the oldest, and among events of one cycle the lowest source, so in unit order
  logic [SOURCES-1:0] served_r;
  logic [SOURCES-1:0] head_left;
  logic [SRC_W-1:0] pick_source;
  logic picked;

  assign head_left = order_valid ? order_head & ~served_r : '0;

  always_comb begin
    queued_pop  = '0;
    picked      = 1'b0;
    pick_source = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (!picked && head_left[s]) begin
        queued_pop[s] = 1'b1;
        picked        = 1'b1;
        pick_source   = SRC_W'(s);
      end
    end
  end

  assign order_pop = picked && (head_left & ~queued_pop) == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      served_r <= '0;
    end else if (order_pop) begin
      served_r <= '0;
    end else begin
      served_r <= served_r | queued_pop;
    end
  end

  logic event_valid_r;
  err_event_t event_r;
  logic [SRC_W-1:0] source_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= 1'b0;
    end else begin
      event_valid_r <= picked;
    end
  end

  err_event_t picked_event;
  always_comb begin
    picked_event = queued[0];
    for (int s = 1; s < SOURCES; s++) begin
      if (queued_pop[s]) begin
        picked_event = queued[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (picked) begin
      event_r  <= picked_event;
      source_r <= pick_source;
    end
  end

  // record: identity of the job from the slot tables
  logic [31:0] record[6];

  always_comb begin
    record[0] = {
      8'(source_r), event_r.detail, 4'd0, i_slot_stream[event_r.job], 3'd0, event_r.err_class, 1'b1
    };
    record[1] = {16'd0, i_slot_tag[event_r.job]};
    record[2] = i_slot_poc[event_r.job];
    record[3] = {event_r.ctb_addr, event_r.slice_addr};
    record[4] = event_r.nal_offset;
    record[5] = event_r.bit_offset;
  end

  logic fifo_full;
  logic push;
  assign push = event_valid_r && !fifo_full;

  nv_ctl_recfifo #(
      .WIDTH(6 * 32),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(push),
      .i_push_data({record[5], record[4], record[3], record[2], record[1], record[0]}),
      .o_full(fifo_full),
      .i_pop(i_pop),
      .o_head_valid(o_head_valid),
      .o_head(o_head),
      .o_count(o_count)
  );

  // counts of dropped records, at most one per source and one at the FIFO each cycle
  logic [3:0] overflow_count;
  always_comb begin
    overflow_count = '0;
    for (int s = 0; s < SOURCES; s++) begin
      overflow_count = overflow_count + 4'(overflow[s]);
    end
  end

  logic recorded_r;
  logic [3:0] dropped_r;
  logic fatal_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recorded_r <= 1'b0;
      dropped_r  <= '0;
      fatal_r    <= 1'b0;
    end else begin
      recorded_r <= push;
      dropped_r  <= overflow_count + 4'(event_valid_r && fifo_full);
      fatal_r    <= event_valid_r && event_r.err_class == ERR_WATCHDOG && fatal_source(source_r);
    end
  end

  assign o_recorded = recorded_r;
  assign o_dropped  = dropped_r;
  assign o_fatal    = fatal_r;

  // events of each job: the one built into a record, and those dropped at a source queue or in nv_axi
  logic [SOURCES-1:0] drop_valid_r;
  job_t [SOURCES-1:0] drop_job_r;
  logic [SOURCES-1:0] drop_bus_r;
  logic [LOST-1:0] lost_r;
  job_t [LOST-1:0] lost_job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_valid_r <= '0;
      lost_r       <= '0;
    end else begin
      drop_valid_r <= overflow;
      lost_r       <= i_lost;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      drop_job_r[s] <= i_event[s].job;
      drop_bus_r[s] <= i_event[s].err_class == ERR_BUS;
    end
    lost_job_r <= i_lost_job;
  end

  // per-slot sums in their own stage, so the slot counts in nv_ctl_jobs take one add
  err_add_t [MAX_JOBS-1:0] add_nxt;
  err_add_t [MAX_JOBS-1:0] add_r;
  logic [MAX_JOBS-1:0] bus_nxt;
  logic [MAX_JOBS-1:0] bus_r;

  always_comb begin
    for (int j = 0; j < MAX_JOBS; j++) begin
      add_nxt[j] = err_add_t'(event_valid_r && event_r.job == JOB_W'(j));
      bus_nxt[j] = event_valid_r && event_r.job == JOB_W'(j) && event_r.err_class == ERR_BUS;
      for (int s = 0; s < SOURCES; s++) begin
        add_nxt[j] = add_nxt[j] + err_add_t'(drop_valid_r[s] && drop_job_r[s] == JOB_W'(j));
        bus_nxt[j] = bus_nxt[j] || (drop_valid_r[s] && drop_job_r[s] == JOB_W'(j) && drop_bus_r[s]);
      end
      for (int l = 0; l < LOST; l++) begin
        add_nxt[j] = add_nxt[j] + err_add_t'(lost_r[l] && lost_job_r[l] == JOB_W'(j));
        bus_nxt[j] = bus_nxt[j] || (lost_r[l] && lost_job_r[l] == JOB_W'(j));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_r <= '0;
      bus_r <= '0;
    end else begin
      add_r <= add_nxt;
      bus_r <= bus_nxt;
    end
  end

  assign o_job_errors = add_r;
  assign o_job_bus    = bus_r;

  // jobs with an event anywhere between the inputs and the slot counts, a cycle late. nv_ctl_jobs holds a
  // job's completion while its flag is up, so every event of the job is in its record and the slot is not
  // reused under an event in flight.
  logic [MAX_JOBS-1:0] busy_nxt;
  logic [MAX_JOBS-1:0] busy_r;

  always_comb begin
    busy_nxt = '0;
    for (int s = 0; s < SOURCES; s++) begin
      busy_nxt = busy_nxt | held[s];
      if (i_event_valid[s]) begin
        busy_nxt[i_event[s].job] = 1'b1;
      end
      if (drop_valid_r[s]) begin
        busy_nxt[drop_job_r[s]] = 1'b1;
      end
    end
    for (int l = 0; l < LOST; l++) begin
      if (i_lost[l]) begin
        busy_nxt[i_lost_job[l]] = 1'b1;
      end
      if (lost_r[l]) begin
        busy_nxt[lost_job_r[l]] = 1'b1;
      end
    end
    if (event_valid_r) begin
      busy_nxt[event_r.job] = 1'b1;
    end
    for (int j = 0; j < MAX_JOBS; j++) begin
      if (add_r[j] != '0) begin
        busy_nxt[j] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= busy_nxt;
    end
  end

  assign o_busy = busy_r;

`ifndef SYNTHESIS
  property p_order_room;
    @(posedge i_clk) disable iff (!i_rst_n) (accepted != '0) |-> order_ready;
  endproperty
  assert property (p_order_room);

  property p_order_matches_queues;
    @(posedge i_clk) disable iff (!i_rst_n) (head_left & ~queued_valid) == '0;
  endproperty
  assert property (p_order_matches_queues);

  property p_order_count;
    @(posedge i_clk) disable iff (!i_rst_n) order_valid == (order_count != '0);
  endproperty
  assert property (p_order_count);

  property p_one_pick;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        queued_pop
    );
  endproperty
  assert property (p_one_pick);

  for (genvar s = 0; s < SOURCES; s++) begin : g_src_check
    property p_count;
      @(posedge i_clk) disable iff (!i_rst_n) queued_valid[s] == (g_src[s].count != '0);
    endproperty
    assert property (p_count);
  end
`endif

endmodule
