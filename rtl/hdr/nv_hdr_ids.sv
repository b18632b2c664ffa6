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
  // numbers of pictures that left every DPB, until a picture record carries them
  input  logic                          i_retire,
  input  pic_id_t                       i_retire_id,
  output logic                          o_retired_valid,
  output pic_id_t                       o_retired_id,
  output logic [$clog2(PIC_IDS+1)-1:0]  o_retired_count,
  input  logic                          i_retired_pop,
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

  nv_hdr_idq #(
    .DEPTH(PIC_IDS)
  ) u_retired (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push(i_retire),
    .i_push_id(i_retire_id),
    .o_valid(o_retired_valid),
    .o_id(o_retired_id),
    .i_pop(i_retired_pop),
    .o_count(o_retired_count)
  );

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
      init_r    <= 1'b1;
      init_id_r <= '0;
      damaged_r <= '0;
    end else begin
      init_r    <= init_nxt;
      init_id_r <= init_id_nxt;
      damaged_r <= damaged_nxt;
    end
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
    @(posedge i_clk) disable iff (!i_rst_n) 32'(free_count) + 32'(o_retired_count) <= PIC_IDS;
  endproperty
  assert property (p_ids_conserved);

  property p_mark_not_alloc;
    @(posedge i_clk) disable iff (!i_rst_n) (i_mark && i_alloc) |-> i_mark_id != o_free_id;
  endproperty
  assert property (p_mark_not_alloc);
`endif

endmodule
