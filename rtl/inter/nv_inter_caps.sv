module nv_inter_caps
  import nv_pkg::*;
  import nv_inter_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_enter,
  input  logic [SLOT_IDX_W-1:0]            i_enter_slot,
  input  logic                             i_measure,
  input  footprint_t [1:0][1:0]            i_fp,
  input  logic [SLOT_IDX_W-1:0]            i_cur,
  input  logic                             i_young,
  input  logic [SLOT_IDX_W-1:0]            i_tail,
  input  logic [BLOCK_SLOTS-1:0]           i_slot_valid,
  input  logic [LOCK_W-1:0]                i_lock [LINES],
  input  logic [1:0][1:0][PLANE_LINES-1:0] i_tail_mask,
  input  logic [SET_W-1:0]                 i_set,
  input  logic [LINE_W-1:0]                i_line,
  input  logic                             i_hit,
  input  logic                             i_took,
  output logic                             o_stall
);

  // lines a block can need in one set and in all, from its footprints
  logic [3:0]           need_set_r [BLOCK_SLOTS][SETS];
  logic [5:0]           need_total_r [BLOCK_SLOTS];
  logic [3:0]           need_set_nxt [SETS];
  logic [5:0]           need_total_nxt;
  logic [3:0]           older_set_max [SETS];
  logic [5:0]           older_total_max;
  logic [WAY_W:0]       set_cap_r [SETS];
  logic [LINE_W:0]      total_cap_r;

  // a footprint of n tile columns from tx0 has (n + 1) / 2 of them with the parity of tx0 and n / 2 with the
  // other, and the same for rows, so each set's need is a product of two such counts; an unused list counts
  // no columns
  always_comb begin
    need_total_nxt = '0;
    for (int k = 0; k < SETS; k++) begin
      need_set_nxt[k] = '0;
    end
    for (int p = 0; p < 2; p++) begin
      for (int l = 0; l < 2; l++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        footprint_t fp;
        /* verilator lint_on UNUSEDSIGNAL */
        logic [2:0] cols_n;
        logic [2:0] rows_n;
        fp     = i_fp[l][p];
        cols_n = fp.used ? 3'(fp.cols) + 3'd1 : 3'd0;
        rows_n = 3'(fp.rows) + 3'd1;
        need_total_nxt += 6'(cols_n * rows_n);
        for (int r = 0; r < 2; r++) begin
          for (int c = 0; c < 2; c++) begin
            logic [1:0] in_cols;
            logic [1:0] in_rows;
            in_cols = 1'(c) == fp.tx0[0] ? 2'((cols_n + 3'd1) >> 1) : 2'(cols_n >> 1);
            in_rows = 1'(r) == fp.ty0[0] ? 2'((rows_n + 3'd1) >> 1) : 2'(rows_n >> 1);
            need_set_nxt[{1'(p), 1'(r), 1'(c)}] += 4'(in_cols) * 4'(in_rows);
          end
        end
      end
    end
  end

  // a young block leaves room in every set for the largest need of the blocks ahead of it, because any of them
  // becomes the oldest before it and then looks up without waiting for the caps
  logic [BLOCK_SLOTS-1:0] other;
  logic [3:0]             set_need [SETS][BLOCK_SLOTS];
  logic [5:0]             total_need [BLOCK_SLOTS];

  always_comb begin
    for (int k = 0; k < BLOCK_SLOTS; k++) begin
      other[k] = i_slot_valid[k] && SLOT_IDX_W'(k) != i_cur;
    end
  end

  // the maxima are pairwise trees of compares, four levels over the 16 slots, to keep the cap within a cycle
  always_comb begin
    for (int k = 0; k < BLOCK_SLOTS; k++) begin
      for (int s = 0; s < SETS; s++) begin
        set_need[s][k] = other[k] ? need_set_r[k][s] : '0;
      end
      total_need[k] = other[k] ? need_total_r[k] : '0;
    end
    for (int width = BLOCK_SLOTS / 2; width >= 1; width = width >> 1) begin
      for (int k = 0; k < width; k++) begin
        for (int s = 0; s < SETS; s++) begin
          set_need[s][k] = set_need[s][2 * k] > set_need[s][2 * k + 1] ? set_need[s][2 * k]
                                                                        : set_need[s][2 * k + 1];
        end
        total_need[k] = total_need[2 * k] > total_need[2 * k + 1] ? total_need[2 * k] : total_need[2 * k + 1];
      end
    end
    for (int s = 0; s < SETS; s++) begin
      older_set_max[s] = set_need[s][0];
    end
    older_total_max = total_need[0];
  end

  always_ff @(posedge i_clk) begin
    if (i_enter) begin
      for (int k = 0; k < SETS; k++) begin
        need_set_r[i_enter_slot][k] <= 4'(SET_FOOTPRINT);
      end
      need_total_r[i_enter_slot] <= 6'(FOOTPRINT_MAX);
    end
    if (i_measure) begin
      need_set_r[i_cur]   <= need_set_nxt;
      need_total_r[i_cur] <= need_total_nxt;
    end
    // blocks only leave the table during a walk, so a cap a cycle old is never above the true one
    for (int k = 0; k < SETS; k++) begin
      set_cap_r[k] <= (WAY_W + 1)'(WAYS) - (WAY_W + 1)'(older_set_max[k]);
    end
    total_cap_r <= (LINE_W + 1)'(LINES) - (LINE_W + 1)'(older_total_max);
  end

  // young lines per set are registered, so the lookup adds the line it took in the last cycle
  logic [LINES-1:0]     young_line;
  logic                 new_young;
  logic [WAY_W:0]       young_set_r [SETS];
  logic [LINE_W:0]      young_total_r;
  logic                 took_young_r;
  logic [SET_W-1:0]     took_set_r;
  logic [WAY_W:0]       young_set_now;
  logic [LINE_W:0]      young_total_now;

  always_comb begin
    for (int i = 0; i < LINES; i++) begin
      logic [1:0] held;
      held = 2'(i_tail_mask[0][i / PLANE_LINES][i % PLANE_LINES] && i_slot_valid[i_tail])
             + 2'(i_tail_mask[1][i / PLANE_LINES][i % PLANE_LINES] && i_slot_valid[i_tail]);
      young_line[i] = i_lock[i] > LOCK_W'(held);
    end
  end

  assign young_set_now   = young_set_r[i_set] + (WAY_W + 1)'(took_young_r && took_set_r == i_set);
  assign young_total_now = young_total_r + (LINE_W + 1)'(took_young_r);
  assign new_young       = i_young && (!i_hit || !young_line[i_line]);
  assign o_stall         = new_young && (young_total_now >= total_cap_r || young_set_now >= set_cap_r[i_set]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      took_young_r  <= 1'b0;
      young_total_r <= '0;
    end else begin
      logic [LINE_W:0] total;
      took_young_r <= i_took && new_young;
      total = '0;
      for (int s = 0; s < SETS; s++) begin
        logic [WAY_W:0] n;
        n = '0;
        for (int w = 0; w < WAYS; w++) begin
          n += (WAY_W + 1)'(young_line[s * WAYS + w]);
        end
        young_set_r[s] <= n;
        total += (LINE_W + 1)'(n);
      end
      young_total_r <= total;
    end
  end

  always_ff @(posedge i_clk) begin
    took_set_r <= i_set;
  end

`ifndef SYNTHESIS
  // lines locked by the blocks behind the oldest stay below the cap, in all and in every set
  logic [LINE_W:0] young_count;
  logic [3:0]      need_set_max;

  always_comb begin
    need_set_max = '0;
    for (int s = 0; s < SETS; s++) begin
      if (need_set_nxt[s] > need_set_max) begin
        need_set_max = need_set_nxt[s];
      end
    end
  end

  always_comb begin
    young_count = '0;
    for (int i = 0; i < LINES; i++) begin
      young_count += (LINE_W + 1)'(young_line[i]);
    end
  end

  property p_young_cap;
    @(posedge i_clk) disable iff (!i_rst_n) i_slot_valid[i_tail] |->
      young_count <= (LINE_W + 1)'(LINES) - (LINE_W + 1)'(need_total_r[i_tail]);
  endproperty
  assert property (p_young_cap);

  property p_need_bound;
    @(posedge i_clk) disable iff (!i_rst_n) i_measure |->
      (need_total_nxt <= 6'(FOOTPRINT_MAX) && need_set_max <= 4'(SET_FOOTPRINT));
  endproperty
  assert property (p_need_bound);

  for (genvar s = 0; s < SETS; s++) begin : g_set_cap
    property p_young_set_cap;
      @(posedge i_clk) disable iff (!i_rst_n) i_slot_valid[i_tail] |->
        $countones(young_line[s * WAYS +: WAYS]) <= WAYS - int'(need_set_r[i_tail][s]);
    endproperty
    assert property (p_young_set_cap);
  end
`endif

endmodule
