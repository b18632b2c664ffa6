module nv_intra_dispatch
  import nv_pkg::*;
  import nv_intra_pkg::*;
#(
  parameter int unsigned SW = 10
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_active,
  input  logic                    i_abort,
  // PRED_TU records and the kind of their CU
  input  logic                    i_take,
  input  pred_tu_t                i_tu,
  input  pred_mode_e              i_cu_mode,
  output logic                    o_room,
  output logic                    o_empty,
  // picture parameters
  input  logic [6:0]              i_ctb_size,
  input  logic [3:0]              i_depth_luma,
  input  logic [3:0]              i_depth_chroma,
  input  logic                    i_strong,
  // state of the block datapath
  input  logic                    i_tu_ready,
  input  logic [1:0]              i_held,
  input  recon_block_t [1:0]      i_held_block,
  input  logic                    i_hold_inter,
  input  logic [1:0]              i_ref_busy,
  // forwarded samples of the last 4x4 block of each plane
  input  logic [2:0]              i_fwd_done,
  input  logic [2:0][5:0]         i_fwd_px,
  input  logic [2:0][5:0]         i_fwd_py,
  input  logic [2:0][3:0][SW-1:0] i_fwd_column,
  input  logic [2:0][3:0][SW-1:0] i_fwd_row,
  // reference segments from the neighbour store
  output logic                    o_req_valid,
  output seg_req_t                o_req,
  input  logic [3:0][SW-1:0]      i_seg_data,
  input  logic [3:0]              i_seg_avail,
  // the oldest block, handed to the datapath
  output logic                    o_promote,
  output recon_block_t            o_block,
  output logic                    o_start_issue,
  output logic [5:0]              o_mode,
  output logic                    o_ref,
  output logic [1:0][64:0][SW-1:0] o_top,
  output logic [1:0][64:0][SW-1:0] o_left,
  output logic [1:0][31:0][SW-1:0] o_neg,
  output logic [1:0][SW-1:0]      o_dc,
  output logic                    o_busy
);

  typedef struct packed {
    logic        valid;
    logic        started;
    logic        ref_index;
    tu_kind_e    kind;
    comp_e       plane;
    logic [5:0]  px;
    logic [5:0]  py;
    logic [2:0]  log2;
    logic [5:0]  mode;
    logic        cbf;
  } slot_t;

  // slot 0 is the oldest block
  slot_t [1:0] slot_r;
  slot_t       incoming;
  logic        next_ref_r;
  logic [1:0]  ref_ready_r;

  function automatic logic zero_of(input tu_kind_e kind, input logic cbf);
    return kind != KIND_PCM && !cbf;
  endfunction

  // blocks that the datapath will write into the buffer
  function automatic logic work_of(input tu_kind_e kind, input logic cbf);
    return kind != KIND_INTER || !zero_of(kind, cbf);
  endfunction

  // intra blocks take the two builders in turn
  always_comb begin
    incoming           = '0;
    incoming.valid     = 1'b1;
    incoming.plane     = i_tu.comp;
    incoming.px        = i_tu.comp == COMP_Y ? i_tu.x : i_tu.x >> 1;
    incoming.py        = i_tu.comp == COMP_Y ? i_tu.y : i_tu.y >> 1;
    incoming.log2      = i_tu.log2_size;
    incoming.mode      = i_tu.intra_mode;
    incoming.cbf       = i_tu.cbf;
    incoming.ref_index = i_cu_mode == PRED_INTRA ? !next_ref_r : next_ref_r;
    case (i_cu_mode)
      PRED_INTRA: incoming.kind = KIND_INTRA;
      PRED_PCM:   incoming.kind = KIND_PCM;
      default:    incoming.kind = KIND_INTER;
    endcase
  end

  // builders
  logic [1:0]  ref_start;
  logic [1:0]  ref_busy;
  logic [1:0]  ref_free;
  logic [1:0]  ref_fetch_next;
  logic [1:0]  ref_done;
  logic [1:0]  ref_req_valid_each;
  seg_req_t [1:0] ref_req_each;
  comp_e       start_plane;
  logic [5:0]  start_px;
  logic [5:0]  start_py;
  logic [2:0]  start_log2;
  logic [5:0]  start_mode;
  logic        start_which;
  logic        start_pend;
  logic [5:0]  start_pend_px;
  logic [5:0]  start_pend_py;

  for (genvar k = 0; k < 2; k++) begin : g_ref
    nv_intra_ref #(
      .SW(SW)
    ) u_ref (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(ref_start[k]),
      .i_plane(start_plane),
      .i_px(start_px),
      .i_py(start_py),
      .i_log2(start_log2),
      .i_mode(start_mode),
      .i_plane_size(start_plane == COMP_Y ? i_ctb_size : i_ctb_size >> 1),
      .i_bit_depth(start_plane == COMP_Y ? i_depth_luma : i_depth_chroma),
      .i_strong_enabled(i_strong),
      .i_pend_valid(start_pend),
      .i_pend_px(start_pend_px),
      .i_pend_py(start_pend_py),
      .i_abort(i_abort),
      .o_busy(ref_busy[k]),
      .o_free(ref_free[k]),
      .o_fetch_next(ref_fetch_next[k]),
      .o_done(ref_done[k]),
      .i_fwd_done(i_fwd_done),
      .i_fwd_px(i_fwd_px),
      .i_fwd_py(i_fwd_py),
      .i_fwd_column(i_fwd_column),
      .i_fwd_row(i_fwd_row),
      .o_req_valid(ref_req_valid_each[k]),
      .o_req(ref_req_each[k]),
      .i_seg_data(i_seg_data),
      .i_seg_avail(i_seg_avail),
      .o_top(o_top[k]),
      .o_left(o_left[k]),
      .o_neg(o_neg[k]),
      .o_dc(o_dc[k])
    );
  end

  // only one builder fetches at a time
  assign o_req_valid = ref_req_valid_each != '0;
  assign o_req       = ref_req_valid_each[1] ? ref_req_each[1] : ref_req_each[0];
  assign o_busy      = ref_busy != '0;

  // a builder starts when every earlier block of its plane is written, or when the one that is not is a
  // 4x4 intra block, whose samples are then forwarded. An inter block with a residual holds the buffer's
  // read port, so it stops every start.
  always_comb begin
    comp_e [2:0] earlier_plane;
    tu_kind_e [2:0] earlier_kind;
    logic [2:0][2:0] earlier_log2;
    logic [2:0][5:0] earlier_px;
    logic [2:0][5:0] earlier_py;
    logic [2:0]  earlier_valid;
    int          same;
    logic        pending_four;
    logic [5:0]  pending_px;
    logic [5:0]  pending_py;
    logic        found;
    ref_start     = '0;
    start_plane   = slot_r[0].plane;
    start_px      = slot_r[0].px;
    start_py      = slot_r[0].py;
    start_log2    = slot_r[0].log2;
    start_mode    = slot_r[0].mode;
    start_which   = 1'b0;
    start_pend    = 1'b0;
    start_pend_px = '0;
    start_pend_py = '0;
    found         = 1'b0;
    for (int i = 0; i < 2; i++) begin
      for (int e = 0; e < 2; e++) begin
        earlier_plane[e] = i_held_block[e].plane;
        earlier_kind[e]  = i_held_block[e].kind;
        earlier_log2[e]  = i_held_block[e].log2;
        earlier_px[e]    = i_held_block[e].px;
        earlier_py[e]    = i_held_block[e].py;
        earlier_valid[e] = i_held[e];
      end
      earlier_plane[2] = slot_r[0].plane;
      earlier_kind[2]  = slot_r[0].kind;
      earlier_log2[2]  = slot_r[0].log2;
      earlier_px[2]    = slot_r[0].px;
      earlier_py[2]    = slot_r[0].py;
      earlier_valid[2] = i == 1 && work_of(slot_r[0].kind, slot_r[0].cbf);
      same         = 0;
      pending_four = 1'b0;
      pending_px   = '0;
      pending_py   = '0;
      for (int e = 0; e < 3; e++) begin
        if (earlier_valid[e] && earlier_plane[e] == slot_r[i].plane) begin
          same++;
          pending_four = earlier_kind[e] == KIND_INTRA && earlier_log2[e] == 3'd2;
          pending_px   = earlier_px[e];
          pending_py   = earlier_py[e];
        end
      end
      if (!found && i_active && slot_r[i].valid && slot_r[i].kind == KIND_INTRA && !slot_r[i].started
          && ref_free[slot_r[i].ref_index] && !i_ref_busy[slot_r[i].ref_index]
          && !ref_fetch_next[!slot_r[i].ref_index]
          && !i_hold_inter && !(i == 1 && slot_r[0].kind == KIND_INTER && !zero_of(slot_r[0].kind, slot_r[0].cbf))
          && (same == 0 || (same == 1 && pending_four && slot_r[i].log2 == 3'd2))) begin
        found                            = 1'b1;
        ref_start[slot_r[i].ref_index]   = 1'b1;
        start_plane                      = slot_r[i].plane;
        start_px                         = slot_r[i].px;
        start_py                         = slot_r[i].py;
        start_log2                       = slot_r[i].log2;
        start_mode                       = slot_r[i].mode;
        start_which                      = 1'(i);
        start_pend                       = same == 1;
        start_pend_px                    = pending_px;
        start_pend_py                    = pending_py;
      end
    end
  end

  // promotion of the oldest block
  assign o_promote     = i_active && slot_r[0].valid && i_tu_ready
                         && (slot_r[0].kind != KIND_INTRA || ref_ready_r[slot_r[0].ref_index]
                             || ref_done[slot_r[0].ref_index]);
  always_comb begin
    o_block.kind  = slot_r[0].kind;
    o_block.plane = slot_r[0].plane;
    o_block.px    = slot_r[0].px;
    o_block.py    = slot_r[0].py;
    o_block.log2  = slot_r[0].log2;
    o_block.zero  = zero_of(slot_r[0].kind, slot_r[0].cbf);
    o_block.depth = slot_r[0].plane == COMP_Y ? i_depth_luma : i_depth_chroma;
  end
  assign o_start_issue = o_promote && slot_r[0].kind != KIND_PCM
                         && (slot_r[0].kind == KIND_INTRA || !zero_of(slot_r[0].kind, slot_r[0].cbf));
  assign o_mode        = slot_r[0].mode;
  assign o_ref         = slot_r[0].ref_index;
  assign o_room        = !slot_r[1].valid || o_promote;
  assign o_empty       = !slot_r[0].valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r      <= '0;
      next_ref_r  <= 1'b0;
      ref_ready_r <= '0;
    end else if (i_abort) begin
      slot_r      <= '0;
      ref_ready_r <= '0;
    end else begin
      slot_t [1:0] slots;
      slots = slot_r;
      if (ref_start != '0) begin
        slots[start_which].started = 1'b1;
      end
      if (o_promote) begin
        slots[0] = slots[1];
        slots[1] = '0;
      end
      if (i_take) begin
        if (!slots[0].valid) begin
          slots[0] = incoming;
        end else begin
          slots[1] = incoming;
        end
        if (i_cu_mode == PRED_INTRA) begin
          next_ref_r <= !next_ref_r;
        end
      end
      slot_r <= slots;
      for (int k = 0; k < 2; k++) begin
        if (o_promote && slot_r[0].kind == KIND_INTRA && slot_r[0].ref_index == 1'(k)) begin
          ref_ready_r[k] <= 1'b0;
        end else if (ref_done[k]) begin
          ref_ready_r[k] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  property p_take_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_room;
  endproperty
  assert property (p_take_room);

  property p_one_fetch;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(ref_req_valid_each);
  endproperty
  assert property (p_one_fetch);

  property p_slots_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) slot_r[1].valid |-> slot_r[0].valid;
  endproperty
  assert property (p_slots_in_order);
`endif

endmodule
