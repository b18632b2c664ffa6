module nv_mvd_pass
  import nv_pkg::*;
  import nv_mvd_pkg::*;
#(
  parameter int unsigned LINE_DEPTH   = 1024,
  parameter int unsigned COLUMN_DEPTH = 544
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_start,
  output logic                          o_idle,
  input  ctu_info_t                     i_info,
  input  logic [CTB_X_W-1:0]            i_ctb_x,
  input  logic [CTB_Y_W-1:0]            i_ctb_y,
  input  logic [2:0]                    i_log2_ctb,
  input  logic [X_W-1:0]                i_width,
  input  logic [Y_W-1:0]                i_height,
  input  logic [UNITS*UNITS-1:0]        i_inter_map,
  input  ref_info_t [1:0][MAX_REFS-1:0] i_refs,
  input  logic [127:0]                  i_v_pu,
  input  logic [127:0]                  i_h_pu,
  // read ports the PU derivation takes in this cycle
  input  logic                          i_store_busy,
  input  logic                          i_line_busy,
  input  logic                          i_column_busy,
  // CTU store, line and column reads (data one cycle later)
  output logic                          o_store_rd_en,
  output logic [UNIT_IDX_W-1:0]         o_store_addr,
  input  motion_t                       i_store_q,
  output logic                          o_line_rd_en,
  output logic [$clog2(LINE_DEPTH)-1:0] o_line_rd_addr,
  input  motion_t                       i_line_q,
  output logic                          o_column_rd_en,
  output logic [$clog2(COLUMN_DEPTH)-1:0] o_column_rd_addr,
  input  motion_t                       i_column_q,
  // line and column updates
  output logic                          o_line_wr_en,
  output logic [$clog2(LINE_DEPTH)-1:0] o_line_wr_addr,
  output logic                          o_column_wr_en,
  output logic [$clog2(COLUMN_DEPTH)-1:0] o_column_wr_addr,
  output motion_t                       o_wr_data,
  output logic                          o_corner_en,
  output motion_t                       o_corner,
  // motion_edge and mf streams of the CTB
  output logic                          o_edge_valid,
  input  logic                          i_edge_ready,
  output edge_rec_t                     o_edge,
  output logic                          o_mf_valid,
  input  logic                          i_mf_ready,
  output mf_rec_t                       o_mf
);

  localparam int unsigned LINE_W   = $clog2(LINE_DEPTH);
  localparam int unsigned COLUMN_W = $clog2(COLUMN_DEPTH);

  typedef enum logic [2:0] {
    B_IDLE,
    B_OPEN,
    B_SCAN,
    B_EDGES,
    B_CLOSE
  } pass_state_e;

  pass_state_e state_r;
  logic [1:0]  edge_beat_r;
  logic [127:0] v_pu_r;
  logic [127:0] h_pu_r;

  logic       active_r;
  logic [3:0] last_unit;
  logic [3:0] issue_r_r;
  logic [3:0] issue_k_r;
  logic       issue_left_r;
  logic       p1_valid_r;
  logic       p1_fresh_r;
  logic [3:0] p1_r_r;
  logic [3:0] p1_k_r;
  logic       stall;
  logic       port_free;
  logic       issue;
  logic       open;
  motion_t    prev_r;
  motion_t    row_r [UNITS];
  logic [127:0] v_mv_r;
  logic [127:0] h_mv_r;
  logic       scan_done_r;

  assign last_unit = 4'((5'd1 << (i_log2_ctb - 3'd2)) - 5'd1);
  assign open      = state_r == B_OPEN && i_edge_ready && i_mf_ready;

  // the PU derivation keeps priority on every read port, so a unit waits until its ports are free
  assign port_free = !i_store_busy && !(issue_r_r == '0 && i_line_busy) && !(issue_k_r == '0 && i_column_busy);
  assign issue     = active_r && issue_left_r && !stall && port_free;

  assign o_store_rd_en    = issue;
  assign o_line_rd_en     = issue && issue_r_r == '0;
  assign o_column_rd_en   = issue && issue_k_r == '0;
  assign o_store_addr     = {issue_r_r, issue_k_r};
  assign o_line_rd_addr   = LINE_W'((LINE_W'(i_ctb_x) << (i_log2_ctb - 3'd2)) + LINE_W'(issue_k_r));
  assign o_column_rd_addr = COLUMN_W'((COLUMN_W'(i_ctb_y) << (i_log2_ctb - 3'd2)) + COLUMN_W'(issue_r_r));

  // the unit at stage 1; a stalled unit keeps what it read, because the ports may serve a PU meanwhile
  motion_t cur;
  motion_t left;
  motion_t up;
  motion_t line_now;
  motion_t cur_hold_r;
  motion_t left_hold_r;
  motion_t up_hold_r;
  motion_t line_hold_r;
  motion_t cur_use;
  motion_t left_use;
  motion_t up_use;
  motion_t line_use;
  logic    mf_slot;
  logic    advance;

  assign cur     = i_inter_map[{p1_r_r, p1_k_r}] ? i_store_q : '0;
  assign left    = p1_k_r != '0 ? prev_r : (i_ctb_x != '0 ? i_column_q : '0);
  assign up      = p1_r_r != '0 ? row_r[p1_k_r] : (i_ctb_y != '0 ? i_line_q : '0);
  assign line_now = i_ctb_y != '0 ? i_line_q : '0;

  assign cur_use  = p1_fresh_r ? cur : cur_hold_r;
  assign left_use = p1_fresh_r ? left : left_hold_r;
  assign up_use   = p1_fresh_r ? up : up_hold_r;
  assign line_use = p1_fresh_r ? line_now : line_hold_r;

  // one entry per 16x16 block inside the picture
  logic [X_W-1:0] unit_x;
  logic [Y_W-1:0] unit_y;

  assign unit_x  = (X_W'(i_ctb_x) << i_log2_ctb) + X_W'({p1_k_r, 2'b00});
  assign unit_y  = (Y_W'(i_ctb_y) << i_log2_ctb) + Y_W'({p1_r_r, 2'b00});
  assign mf_slot = p1_valid_r && p1_r_r[1:0] == 2'd0 && p1_k_r[1:0] == 2'd0 && unit_x < i_width && unit_y < i_height;
  assign stall   = mf_slot && !i_mf_ready;
  assign advance = p1_valid_r && !stall;

  mf_entry_t entry;

  always_comb begin
    entry              = '0;
    entry.pred_l0      = cur_use.pred_l0;
    entry.pred_l1      = cur_use.pred_l1;
    entry.long_term_l0 = cur_use.pred_l0 && i_refs[0][cur_use.ref_idx_l0].long_term;
    entry.long_term_l1 = cur_use.pred_l1 && i_refs[1][cur_use.ref_idx_l1].long_term;
    entry.poc_diff_l0  = cur_use.pred_l0 ? i_refs[0][cur_use.ref_idx_l0].poc_diff : '0;
    entry.poc_diff_l1  = cur_use.pred_l1 ? i_refs[1][cur_use.ref_idx_l1].poc_diff : '0;
    entry.mv_l0        = cur_use.mv_l0;
    entry.mv_l1        = cur_use.mv_l1;
  end

  assign o_wr_data        = cur_use;
  assign o_line_wr_en     = advance && p1_r_r == last_unit;
  assign o_line_wr_addr   = LINE_W'((LINE_W'(i_ctb_x) << (i_log2_ctb - 3'd2)) + LINE_W'(p1_k_r));
  assign o_column_wr_en   = advance && p1_k_r == last_unit;
  assign o_column_wr_addr = COLUMN_W'((COLUMN_W'(i_ctb_y) << (i_log2_ctb - 3'd2)) + COLUMN_W'(p1_r_r));
  // the old line entry at the last column is the next CTB's above-left neighbour
  assign o_corner_en      = advance && p1_r_r == '0 && p1_k_r == last_unit;
  assign o_corner         = line_use;

  // scan of the CTB's units in raster order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      issue_left_r <= 1'b0;
      p1_valid_r   <= 1'b0;
      p1_fresh_r   <= 1'b0;
      scan_done_r  <= 1'b0;
      issue_r_r    <= '0;
      issue_k_r    <= '0;
    end else begin
      scan_done_r <= 1'b0;
      p1_fresh_r  <= issue;
      if (open) begin
        active_r     <= 1'b1;
        issue_left_r <= 1'b1;
        issue_r_r    <= '0;
        issue_k_r    <= '0;
      end else if (active_r) begin
        if (!stall) begin
          p1_valid_r <= issue;
        end
        if (issue) begin
          issue_k_r <= issue_k_r == last_unit ? '0 : issue_k_r + 1'b1;
          if (issue_k_r == last_unit) begin
            issue_r_r <= issue_r_r + 1'b1;
            if (issue_r_r == last_unit) begin
              issue_left_r <= 1'b0;
            end
          end
        end
        if (!issue_left_r && advance && p1_r_r == last_unit && p1_k_r == last_unit) begin
          active_r    <= 1'b0;
          scan_done_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      p1_r_r <= issue_r_r;
      p1_k_r <= issue_k_r;
    end
    if (p1_valid_r && stall) begin
      cur_hold_r  <= cur_use;
      left_hold_r <= left_use;
      up_hold_r   <= up_use;
      line_hold_r <= line_use;
    end
    if (open) begin
      v_mv_r <= '0;
      h_mv_r <= '0;
    end else if (advance) begin
      prev_r          <= cur_use;
      row_r[p1_k_r]   <= cur_use;
      if (!p1_k_r[0]) begin
        v_mv_r[{p1_k_r[3:1], p1_r_r}] <= motion_differs(left_use, cur_use);
      end
      if (!p1_r_r[0]) begin
        h_mv_r[{p1_r_r[3:1], p1_k_r}] <= motion_differs(up_use, cur_use);
      end
    end
  end

  // framing and edge beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= B_IDLE;
      edge_beat_r <= '0;
    end else begin
      case (state_r)
        B_IDLE: begin
          if (i_start) begin
            state_r <= B_OPEN;
          end
        end
        B_OPEN: begin
          if (open) begin
            state_r <= B_SCAN;
          end
        end
        B_SCAN: begin
          if (scan_done_r) begin
            state_r     <= B_EDGES;
            edge_beat_r <= '0;
          end
        end
        B_EDGES: begin
          if (i_edge_ready) begin
            edge_beat_r <= edge_beat_r + 1'b1;
            if (edge_beat_r == 2'd3) begin
              state_r <= B_CLOSE;
            end
          end
        end
        B_CLOSE: begin
          if (i_edge_ready && i_mf_ready) begin
            state_r <= B_IDLE;
          end
        end
        default: state_r <= B_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == B_IDLE && i_start) begin
      v_pu_r <= i_v_pu;
      h_pu_r <= i_h_pu;
    end
  end

  always_comb begin
    o_edge_valid = 1'b0;
    o_edge       = '0;
    o_mf_valid   = 1'b0;
    o_mf         = '0;
    case (state_r)
      B_OPEN: begin
        o_edge_valid = open;
        o_mf_valid   = open;
        o_edge       = '{kind: K_CTU, beat_kind: EDGE_V_PU, payload: EDGE_PAYLOAD_W'(i_info)};
        o_mf         = '{kind: K_CTU, payload: MF_PAYLOAD_W'(i_info)};
      end
      B_SCAN: begin
        o_mf_valid = mf_slot && i_mf_ready;
        o_mf       = '{kind: K_DATA, payload: MF_PAYLOAD_W'(entry)};
      end
      B_EDGES: begin
        o_edge_valid     = i_edge_ready;
        o_edge.kind      = K_DATA;
        o_edge.beat_kind = edge_beat_e'(edge_beat_r);
        case (edge_beat_e'(edge_beat_r))
          EDGE_V_PU: o_edge.payload = EDGE_PAYLOAD_W'(v_pu_r);
          EDGE_V_MV: o_edge.payload = EDGE_PAYLOAD_W'(v_mv_r);
          EDGE_H_PU: o_edge.payload = EDGE_PAYLOAD_W'(h_pu_r);
          default:   o_edge.payload = EDGE_PAYLOAD_W'(h_mv_r);
        endcase
      end
      B_CLOSE: begin
        o_edge_valid = i_edge_ready && i_mf_ready;
        o_mf_valid   = i_edge_ready && i_mf_ready;
        o_edge       = '{kind: K_CTU_END, beat_kind: EDGE_V_PU, payload: '0};
        o_mf         = '{kind: K_CTU_END, payload: '0};
      end
      default: begin
      end
    endcase
  end

  assign o_idle = state_r == B_IDLE;

`ifndef SYNTHESIS
  property p_slot_hold;
    @(posedge i_clk) disable iff (!i_rst_n) (mf_slot && !i_mf_ready) |=> mf_slot;
  endproperty
  assert property (p_slot_hold);

  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == B_IDLE;
  endproperty
  assert property (p_start_idle);

  // a read the PU derivation makes is never taken from the pass
  property p_ports_shared;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(o_store_rd_en && i_store_busy) && !(o_line_rd_en && i_line_busy) && !(o_column_rd_en && i_column_busy);
  endproperty
  assert property (p_ports_shared);
`endif

endmodule
