module nv_hdr_ids
  import nv_pkg::*;
#(
  parameter int unsigned PIC_IDS = 1 << PIC_ID_W
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  // free list
  output logic                          o_free_valid,
  output pic_id_t                       o_free_id,
  input  logic                          i_alloc,
  input  pic_release_t                  i_release,
  // numbers of pictures that left every DPB: the marked DPB entries one a cycle, then up to 16 queued ones
  // for the next picture record when asked
  input  logic                          i_drop,
  input  logic [DPB_SIZE-1:0]           i_drop_mask,
  input  pic_id_t [DPB_SIZE-1:0]        i_entry_ids,
  input  logic                          i_gather,
  input  logic                          i_retire,
  input  pic_id_t                       i_retire_id,
  output logic                          o_busy,
  output logic [DPB_SIZE-1:0]           o_release_valid,
  output pic_id_t [DPB_SIZE-1:0]        o_release_id,
  // damaged pictures by number
  input  logic                          i_mark,
  input  pic_id_t                       i_mark_id,
  input  pic_id_t                       i_lookup_id,
  output logic                          o_lookup_damaged
);

  localparam int unsigned ID_COUNT_W = $clog2(PIC_IDS + 1);

  logic                    init_r;
  logic                    init_nxt;
  pic_id_t                 init_id_r;
  pic_id_t                 init_id_nxt;
  logic [PIC_IDS-1:0]      damaged_r;
  logic [PIC_IDS-1:0]      damaged_nxt;
  logic                    free_push;
  pic_id_t                 free_push_id;
  logic [ID_COUNT_W-1:0]   free_count;
  logic [DPB_SIZE-1:0]     pending_r;
  logic [DPB_SIZE-1:0]     pending_nxt;
  logic                    gather_r;
  logic                    gather_nxt;
  logic [DPB_SIZE-1:0]     release_valid_r;
  logic [DPB_SIZE-1:0]     release_valid_nxt;
  pic_id_t [DPB_SIZE-1:0]  release_id_r;
  pic_id_t [DPB_SIZE-1:0]  release_id_nxt;
  logic [4:0]              release_count_r;
  logic [4:0]              release_count_nxt;
  slot_t                   pending_slot;
  logic                    retire;
  pic_id_t                 retire_id;
  logic                    retired_valid;
  pic_id_t                 retired_id;
  logic [ID_COUNT_W-1:0]   retired_count;
  logic                    retired_pop;

  // every number enters the free list once after reset, one a cycle
  always_comb begin
    init_nxt    = init_r;
    init_id_nxt = init_id_r;
    if (init_r) begin
      init_id_nxt = init_id_r + 1'b1;
      if (32'(init_id_r) == PIC_IDS - 1) begin
        init_nxt = 1'b0;
      end
    end
  end

  assign free_push    = init_r || i_release.valid;
  assign free_push_id = init_r ? init_id_r : i_release.pic_id;

  nv_hdr_idq #(
    .DEPTH(PIC_IDS)
  ) u_free (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push(free_push),
    .i_push_id(free_push_id),
    .o_valid(o_free_valid),
    .o_id(o_free_id),
    .i_pop(i_alloc),
    .o_count(free_count)
  );

  // lowest DPB entry whose number still has to be queued
  always_comb begin
    pending_slot = '0;
    for (int s = DPB_SIZE - 1; s >= 0; s--) begin
      if (pending_r[s]) begin
        pending_slot = slot_t'(s);
      end
    end
  end

  always_comb begin
    pending_nxt       = pending_r;
    gather_nxt        = gather_r;
    release_valid_nxt = release_valid_r;
    release_id_nxt    = release_id_r;
    release_count_nxt = release_count_r;
    retire            = i_retire;
    retire_id         = i_retire_id;
    retired_pop       = 1'b0;

    if (i_drop) begin
      pending_nxt = i_drop_mask;
      gather_nxt  = i_gather;
      if (i_gather) begin
        release_valid_nxt = '0;
        release_count_nxt = '0;
      end
    end else if (pending_r != '0) begin
      retire                    = 1'b1;
      retire_id                 = i_entry_ids[pending_slot];
      pending_nxt[pending_slot] = 1'b0;
    end else if (gather_r) begin
      // a number pushed in the last cycles counts before it can be popped, so the gather waits for it
      if (release_count_r == 5'(DPB_SIZE) || retired_count == '0) begin
        gather_nxt = 1'b0;
      end else if (retired_valid) begin
        retired_pop                              = 1'b1;
        release_valid_nxt[release_count_r[3:0]] = 1'b1;
        release_id_nxt[release_count_r[3:0]]    = retired_id;
        release_count_nxt                        = release_count_r + 5'd1;
      end
    end
  end

  nv_hdr_idq #(
    .DEPTH(PIC_IDS)
  ) u_retired (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push(retire),
    .i_push_id(retire_id),
    .o_valid(retired_valid),
    .o_id(retired_id),
    .i_pop(retired_pop),
    .o_count(retired_count)
  );

  assign o_busy          = pending_r != '0 || gather_r;
  assign o_release_valid = release_valid_r;
  assign o_release_id    = release_id_r;

  always_comb begin
    damaged_nxt = damaged_r;
    if (i_alloc) begin
      damaged_nxt[o_free_id] = 1'b0;
    end
    if (i_mark) begin
      damaged_nxt[i_mark_id] = 1'b1;
    end
  end

  assign o_lookup_damaged = damaged_r[i_lookup_id];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r          <= 1'b1;
      init_id_r       <= '0;
      damaged_r       <= '0;
      pending_r       <= '0;
      gather_r        <= 1'b0;
      release_valid_r <= '0;
      release_count_r <= '0;
    end else begin
      init_r          <= init_nxt;
      init_id_r       <= init_id_nxt;
      damaged_r       <= damaged_nxt;
      pending_r       <= pending_nxt;
      gather_r        <= gather_nxt;
      release_valid_r <= release_valid_nxt;
      release_count_r <= release_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    release_id_r <= release_id_nxt;
  end

`ifndef SYNTHESIS
  property p_no_release_in_init;
    @(posedge i_clk) disable iff (!i_rst_n) init_r |-> !i_release.valid;
  endproperty
  assert property (p_no_release_in_init);

  property p_release_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_release.valid |-> 32'(i_release.pic_id) < PIC_IDS;
  endproperty
  assert property (p_release_in_range);

  // a number is in the free list, in the retired queue, or held by a picture, never in two of them
  property p_ids_conserved;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(free_count) + 32'(retired_count) <= PIC_IDS;
  endproperty
  assert property (p_ids_conserved);

  property p_drop_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_drop |-> !o_busy;
  endproperty
  assert property (p_drop_idle);

  // the own number of a picture without a DPB entry is queued only while no marking is being queued
  property p_retire_alone;
    @(posedge i_clk) disable iff (!i_rst_n) i_retire |-> (!o_busy && !i_drop);
  endproperty
  assert property (p_retire_alone);

  property p_mark_not_alloc;
    @(posedge i_clk) disable iff (!i_rst_n) (i_mark && i_alloc) |-> i_mark_id != o_free_id;
  endproperty
  assert property (p_mark_not_alloc);
`endif

endmodule
