module nv_hdr_dpb
  import nv_pkg::*;
  import nv_hdr_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  // state table transfer
  input  logic                          i_clear,
  input  logic                          i_load_valid,
  input  slot_t                         i_load_slot,
  input  dpb_entry_t                    i_load_entry,
  output dpb_entry_t [DPB_SIZE-1:0]     o_entries,
  // reference picture set of a new picture
  input  logic                          i_rps_begin,
  input  logic                          i_keep_all,
  input  logic                          i_mark_all_unused,
  input  logic                          i_rps_valid,
  input  logic [2:0]                    i_rps_kind,
  input  poc_t                          i_rps_poc,
  input  logic                          i_rps_lsb_only,
  input  poc_t                          i_lsb_mask,
  input  poc_t                          i_cur_poc,
  input  logic [12:0]                   i_cur_width,
  input  logic [11:0]                   i_cur_height,
  input  logic [2:0]                    i_cur_tid,
  // a picture of the DPB that was not concealed whole has the POC of i_cur_poc, registered
  output logic                          o_poc_in_dpb,
  output logic                          o_missing,
  output logic [7:0]                    o_missing_poc,
  input  logic [DPB_SIZE-1:0]           i_in_flight,
  output logic [MAX_JOBS-1:0]           o_ref_jobs,
  // marking, concealment reference and slot of the new picture
  input  logic                          i_finish,
  output logic                          o_finish_done,
  output slot_t                         o_cur_slot,
  output logic                          o_dpb_full,
  output logic [DPB_SIZE-1:0]           o_release_mask,
  output logic                          o_conceal_valid,
  output slot_t                         o_conceal_slot,
  output logic                          o_uses_damaged,
  input  logic                          i_insert,
  input  slot_t                         i_insert_slot,
  input  dpb_entry_t                    i_insert_entry,
  // a completed picture found damaged
  input  logic                          i_mark,
  input  pic_id_t                       i_mark_id,
  // reference lists of a slice
  input  logic                          i_list_start,
  input  logic [4:0]                    i_num_l0,
  input  logic [4:0]                    i_num_l1,
  input  logic                          i_mod_l0,
  input  logic                          i_mod_l1,
  input  logic [MAX_REFS-1:0][3:0]      i_entry_l0,
  input  logic [MAX_REFS-1:0][3:0]      i_entry_l1,
  output logic                          o_list_done,
  output ref_entry_t [MAX_REFS-1:0]     o_list0,
  output ref_entry_t [MAX_REFS-1:0]     o_list1,
  output logic [4:0]                    o_num_curr
);

  localparam logic [2:0] RPS_ST_BEFORE = 3'd0;
  localparam logic [2:0] RPS_ST_AFTER  = 3'd1;
  localparam logic [2:0] RPS_LT_CURR   = 3'd3;

  // found: a picture of the entry's POC is held, usable or not; generated: that picture is a generated one
  // order: where the entry's POC sits among the current entries, in the order in which they came
  typedef struct packed {
    logic       missing;
    logic       found;
    logic       generated;
    slot_t      slot;
    logic [3:0] order;
  } curr_t;

  typedef enum logic [2:0] {
    D_IDLE,
    D_CONCEAL,
    D_LIST,
    D_CONCEAL_LAST,
    D_GENERATE
  } dpb_state_e;

  dpb_state_e                  state_r;
  dpb_state_e                  state_nxt;
  dpb_entry_t [DPB_SIZE-1:0]   dpb_r;
  dpb_entry_t [DPB_SIZE-1:0]   dpb_nxt;
  logic [DPB_SIZE-1:0]         keep_r;
  logic [DPB_SIZE-1:0]         keep_nxt;
  logic [DPB_SIZE-1:0]         lt_mark_r;
  logic [DPB_SIZE-1:0]         lt_mark_nxt;
  curr_t [15:0]                before_r;
  curr_t [15:0]                before_nxt;
  curr_t [15:0]                after_r;
  curr_t [15:0]                after_nxt;
  curr_t [15:0]                ltc_r;
  curr_t [15:0]                ltc_nxt;
  logic [4:0]                  n_before_r;
  logic [4:0]                  n_before_nxt;
  logic [4:0]                  n_after_r;
  logic [4:0]                  n_after_nxt;
  logic [4:0]                  n_ltc_r;
  logic [4:0]                  n_ltc_nxt;
  poc_t [15:0]                 curr_poc_r;
  poc_t [15:0]                 curr_poc_nxt;
  /* verilator lint_off UNUSEDSIGNAL */
  curr_t                       place;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        missing_r;
  logic                        missing_nxt;
  poc_t                        missing_poc_r;
  poc_t                        missing_poc_nxt;
  logic [DPB_SIZE-1:0]         release_r;
  logic [DPB_SIZE-1:0]         release_nxt;
  logic [3:0]                  scan_r;
  logic [3:0]                  scan_nxt;
  logic                        best_valid_r;
  logic                        best_valid_nxt;
  slot_t                       best_slot_r;
  slot_t                       best_slot_nxt;
  poc_t                        best_dist_r;
  poc_t                        best_dist_nxt;
  poc_t                        best_poc_r;
  poc_t                        best_poc_nxt;
  logic                        best_generated_r;
  logic                        best_generated_nxt;
  logic                        cand_valid_r;
  logic                        cand_valid_nxt;
  slot_t                       cand_slot_r;
  poc_t                        cand_dist_r;
  poc_t                        cand_poc_r;
  logic                        cand_generated_r;
  logic                        finish_done_r;
  logic                        finish_done_nxt;
  logic                        list_done_r;
  logic                        list_done_nxt;
  logic [3:0]                  wrap0_r;
  logic [3:0]                  wrap0_nxt;
  logic [3:0]                  wrap1_r;
  logic [3:0]                  wrap1_nxt;
  ref_entry_t [MAX_REFS-1:0]   list0_r;
  ref_entry_t [MAX_REFS-1:0]   list0_nxt;
  ref_entry_t [MAX_REFS-1:0]   list1_r;
  ref_entry_t [MAX_REFS-1:0]   list1_nxt;
  logic [DPB_SIZE-1:0]         used_r;
  logic [DPB_SIZE-1:0]         used_nxt;
  logic                        list_missing_r;
  logic                        list_missing_nxt;

  logic [DPB_SIZE-1:0]         size_ok;
  logic [DPB_SIZE-1:0]         st_hit;
  logic [DPB_SIZE-1:0]         lt_hit;
  logic                        hit_found;
  slot_t                       hit_slot;
  logic                        hit_missing;
  logic [4:0]                  num_curr;
  logic                        free_found;
  logic                        spare_found;
  logic [DPB_SIZE-1:0]         free_mask;
  logic [DPB_SIZE-1:0]         free_first;
  logic                        generate_now;
  slot_t                       free_slot;
  logic [4:0]                  place_index;
  poc_t                        scan_dist;
  logic                        scan_candidate;
  /* verilator lint_off UNUSEDSIGNAL */
  curr_t                       pick0;
  curr_t                       pick1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0]                  idx0;
  logic [3:0]                  idx1;
  logic                        poc_match;

  assign num_curr   = n_before_r + n_after_r + n_ltc_r;
  assign o_num_curr = num_curr;

  // match one RPS entry against every picture at once
  always_comb begin
    hit_found = 1'b0;
    hit_slot  = '0;
    for (int s = 0; s < DPB_SIZE; s++) begin
      size_ok[s] = dpb_r[s].width == i_cur_width && dpb_r[s].height == i_cur_height;
      st_hit[s]  = dpb_r[s].valid && !dpb_r[s].long_term && !lt_mark_r[s] && dpb_r[s].poc == i_rps_poc;
      lt_hit[s]  = dpb_r[s].valid &&
                   (i_rps_lsb_only ? (dpb_r[s].poc & i_lsb_mask) == i_rps_poc : dpb_r[s].poc == i_rps_poc);
    end
    for (int s = DPB_SIZE - 1; s >= 0; s--) begin
      if (i_rps_kind >= RPS_LT_CURR ? lt_hit[s] : st_hit[s]) begin
        hit_found = 1'b1;
        hit_slot  = slot_t'(s);
      end
    end
    // a current entry of a higher TemporalId counts as missing
    hit_missing = !hit_found || !size_ok[hit_slot] || dpb_r[hit_slot].tid > i_cur_tid;
  end

  // POC of the header against every picture not concealed whole, registered off the parser's path
  always_comb begin
    poc_match = 1'b0;
    for (int s = 0; s < DPB_SIZE; s++) begin
      poc_match |= dpb_r[s].valid && !dpb_r[s].concealed && !dpb_r[s].generated && dpb_r[s].poc == i_cur_poc;
    end
  end

  always_ff @(posedge i_clk) begin
    o_poc_in_dpb <= poc_match;
  end

  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int s = DPB_SIZE - 1; s >= 0; s--) begin
      free_mask[s] = !dpb_r[s].valid;
      if (!dpb_r[s].valid) begin
        free_found = 1'b1;
        free_slot  = slot_t'(s);
      end
    end
  end

  // the lowest free entry as a one-hot mask, and a second free entry besides it, which the new picture keeps
  assign free_first  = free_mask & (~free_mask + 1'b1);
  assign spare_found = (free_mask & ~free_first) != '0;

  assign scan_dist      = dpb_r[scan_r].poc > i_cur_poc ? dpb_r[scan_r].poc - i_cur_poc
                                                        : i_cur_poc - dpb_r[scan_r].poc;
  assign scan_candidate = dpb_r[scan_r].valid && size_ok[scan_r] && dpb_r[scan_r].tid <= i_cur_tid;

  // entry of the current RPS list at an index, in list 0 and list 1 order
  function automatic curr_t curr_entry(input logic list1, input logic [3:0] k, input logic [4:0] n_before,
                                       input logic [4:0] n_after, input curr_t [15:0] st_before,
                                       input curr_t [15:0] st_after, input curr_t [15:0] lt_curr);
    curr_t       result;
    logic [4:0]  first_n;
    logic [4:0]  second_n;
    logic [4:0]  k5;
    k5       = {1'b0, k};
    first_n  = list1 ? n_after : n_before;
    second_n = list1 ? n_before : n_after;
    if (k5 < first_n) begin
      result = list1 ? st_after[k] : st_before[k];
    end else if (k5 < first_n + second_n) begin
      result = list1 ? st_before[4'(k5 - first_n)] : st_after[4'(k5 - first_n)];
    end else begin
      result = lt_curr[4'(k5 - first_n - second_n)];
    end
    return result;
  endfunction

  // the RPS entry at a place of RefPicListTemp0 before any wrap, which visits every current entry once
  assign place       = curr_entry(1'b0, scan_r, n_before_r, n_after_r, before_r, after_r, ltc_r);
  assign place_index = {1'b0, scan_r};

  assign generate_now = !best_valid_r && place_index < num_curr && place.missing && !place.found && spare_found;

  assign idx0  = i_mod_l0 ? i_entry_l0[scan_r] : wrap0_r;
  assign idx1  = i_mod_l1 ? i_entry_l1[scan_r] : wrap1_r;
  assign pick0 = curr_entry(1'b0, idx0, n_before_r, n_after_r, before_r, after_r, ltc_r);
  assign pick1 = curr_entry(1'b1, idx1, n_before_r, n_after_r, before_r, after_r, ltc_r);

  always_comb begin
    state_nxt       = state_r;
    dpb_nxt         = dpb_r;
    keep_nxt        = keep_r;
    lt_mark_nxt     = lt_mark_r;
    before_nxt      = before_r;
    after_nxt       = after_r;
    ltc_nxt         = ltc_r;
    curr_poc_nxt    = curr_poc_r;
    n_before_nxt    = n_before_r;
    n_after_nxt     = n_after_r;
    n_ltc_nxt       = n_ltc_r;
    missing_nxt     = 1'b0;
    missing_poc_nxt = missing_poc_r;
    release_nxt     = release_r;
    scan_nxt        = scan_r;
    best_valid_nxt  = best_valid_r;
    best_slot_nxt   = best_slot_r;
    best_dist_nxt   = best_dist_r;
    best_poc_nxt    = best_poc_r;
    best_generated_nxt = best_generated_r;
    finish_done_nxt = 1'b0;
    cand_valid_nxt  = 1'b0;
    list_done_nxt   = 1'b0;
    wrap0_nxt       = wrap0_r;
    wrap1_nxt       = wrap1_r;
    list0_nxt       = list0_r;
    list1_nxt       = list1_r;
    used_nxt         = used_r;
    list_missing_nxt = list_missing_r;

    if (i_clear) begin
      for (int s = 0; s < DPB_SIZE; s++) begin
        dpb_nxt[s].valid = 1'b0;
      end
    end
    if (i_load_valid) begin
      dpb_nxt[i_load_slot] = i_load_entry;
    end

    if (i_rps_begin) begin
      release_nxt  = '0;
      keep_nxt     = '0;
      lt_mark_nxt  = '0;
      n_before_nxt = '0;
      n_after_nxt  = '0;
      n_ltc_nxt    = '0;
      used_nxt         = '0;
      list_missing_nxt = 1'b0;
    end
    if (i_mark_all_unused) begin
      for (int s = 0; s < DPB_SIZE; s++) begin
        dpb_nxt[s].valid = 1'b0;
      end
      release_nxt = '0;
      for (int s = 0; s < DPB_SIZE; s++) begin
        release_nxt[s] = dpb_r[s].valid && !dpb_r[s].generated;
      end
    end

    if (i_rps_valid) begin
      if (hit_found) begin
        keep_nxt[hit_slot] = 1'b1;
        if (i_rps_kind >= RPS_LT_CURR) begin
          lt_mark_nxt[hit_slot] = 1'b1;
        end
      end
      case (i_rps_kind)
        RPS_ST_BEFORE: begin
          before_nxt[n_before_r[3:0]] = '{missing: hit_missing, found: hit_found, generated: dpb_r[hit_slot].generated,
                                     slot: hit_slot, order: num_curr[3:0]};
          n_before_nxt = n_before_r + 5'd1;
        end
        RPS_ST_AFTER: begin
          after_nxt[n_after_r[3:0]] = '{missing: hit_missing, found: hit_found, generated: dpb_r[hit_slot].generated,
                                     slot: hit_slot, order: num_curr[3:0]};
          n_after_nxt = n_after_r + 5'd1;
        end
        RPS_LT_CURR: begin
          ltc_nxt[n_ltc_r[3:0]] = '{missing: hit_missing, found: hit_found, generated: dpb_r[hit_slot].generated,
                                     slot: hit_slot, order: num_curr[3:0]};
          n_ltc_nxt = n_ltc_r + 5'd1;
        end
        default: begin
        end
      endcase
      if (i_rps_kind == RPS_ST_BEFORE || i_rps_kind == RPS_ST_AFTER || i_rps_kind == RPS_LT_CURR) begin
        curr_poc_nxt[num_curr[3:0]] = i_rps_poc;
      end
      if ((i_rps_kind == RPS_ST_BEFORE || i_rps_kind == RPS_ST_AFTER || i_rps_kind == RPS_LT_CURR) &&
          hit_missing) begin
        missing_nxt     = 1'b1;
        missing_poc_nxt = i_rps_poc;
      end
    end

    case (state_r)
      D_IDLE: begin
        if (i_finish) begin
          // pictures outside the RPS are no longer references; an IRAP picture has released them all already
          // a generated picture has no number and no slot that the host knows, so it is dropped unreported
          for (int s = 0; s < DPB_SIZE; s++) begin
            release_nxt[s] = release_r[s] || (dpb_r[s].valid && !dpb_r[s].generated && !(keep_r[s] || i_keep_all));
            dpb_nxt[s].valid = dpb_r[s].valid && (keep_r[s] || i_keep_all);
            dpb_nxt[s].long_term = dpb_r[s].long_term || lt_mark_r[s];
          end
          scan_nxt       = '0;
          best_valid_nxt = 1'b0;
          state_nxt      = D_CONCEAL;
        end else if (i_list_start) begin
          scan_nxt  = '0;
          wrap0_nxt = '0;
          wrap1_nxt = '0;
          list0_nxt = '0;
          list1_nxt = '0;
          used_nxt         = '0;
          list_missing_nxt = 1'b0;
          state_nxt = D_LIST;
        end
      end

      // nearest POC in the RPS, the earlier one on a tie: each entry's distance is registered and compared
      // with the best in the next cycle, so the scan takes one cycle more than the entries
      D_CONCEAL: begin
        cand_valid_nxt = scan_candidate;
        scan_nxt       = scan_r + 4'd1;
        if (scan_r == 4'd15) begin
          state_nxt = D_CONCEAL_LAST;
        end
      end
      D_CONCEAL_LAST: begin
        state_nxt = D_GENERATE;
      end

      // with no concealment reference, each current entry whose POC is held by no picture gets a generated
      // picture (8.3.3.2) in the lowest free entry, one a cycle; the new picture keeps the last free entry
      D_GENERATE: begin
        for (int s = 0; s < DPB_SIZE; s++) begin
          if (generate_now && free_first[s]) begin
            dpb_nxt[s].valid     = 1'b1;
            dpb_nxt[s].generated = 1'b1;
            dpb_nxt[s].long_term = place_index >= n_before_r + n_after_r;
            dpb_nxt[s].damaged   = 1'b1;
            dpb_nxt[s].poc       = curr_poc_r[place.order];
            dpb_nxt[s].width     = i_cur_width;
            dpb_nxt[s].height    = i_cur_height;
            dpb_nxt[s].tid       = '0;
            dpb_nxt[s].concealed = 1'b0;
          end
        end
        if (generate_now) begin
          if (place_index < n_before_r) begin
            before_nxt[scan_r].slot = free_slot;
          end else if (place_index < n_before_r + n_after_r) begin
            after_nxt[4'(place_index - n_before_r)].slot = free_slot;
          end else begin
            ltc_nxt[4'(place_index - n_before_r - n_after_r)].slot = free_slot;
          end
        end
        scan_nxt = scan_r + 4'd1;
        if (best_valid_r || place_index + 5'd1 >= num_curr) begin
          finish_done_nxt = 1'b1;
          state_nxt       = D_IDLE;
        end
      end

      // pictures that the active entries use, for the damage of the picture
      D_LIST: begin
        if (num_curr != '0) begin
          // a missing entry takes the concealment reference, or the picture generated for it
          if ({1'b0, scan_r} < i_num_l0) begin
            list0_nxt[scan_r] = pick0.missing ? '{grey: !best_valid_r || best_generated_r,
                                                  slot: best_valid_r ? best_slot_r : pick0.slot}
                                              : '{grey: pick0.generated, slot: pick0.slot};
            list_missing_nxt |= pick0.missing;
            if (!pick0.missing) begin
              used_nxt[pick0.slot] = 1'b1;
            end
          end
          if ({1'b0, scan_r} < i_num_l1) begin
            list1_nxt[scan_r] = pick1.missing ? '{grey: !best_valid_r || best_generated_r,
                                                  slot: best_valid_r ? best_slot_r : pick1.slot}
                                              : '{grey: pick1.generated, slot: pick1.slot};
            list_missing_nxt |= pick1.missing;
            if (!pick1.missing) begin
              used_nxt[pick1.slot] = 1'b1;
            end
          end
        end else begin
          list_missing_nxt |= i_num_l0 != '0 || i_num_l1 != '0;
          list0_nxt[scan_r] = '{grey: !best_valid_r || best_generated_r, slot: best_valid_r ? best_slot_r : '0};
          list1_nxt[scan_r] = '{grey: !best_valid_r || best_generated_r, slot: best_valid_r ? best_slot_r : '0};
        end
        wrap0_nxt = {1'b0, wrap0_r} + 5'd1 >= num_curr ? '0 : wrap0_r + 4'd1;
        wrap1_nxt = {1'b0, wrap1_r} + 5'd1 >= num_curr ? '0 : wrap1_r + 4'd1;
        scan_nxt  = scan_r + 4'd1;
        if (scan_r == 4'd15) begin
          list_done_nxt = 1'b1;
          state_nxt     = D_IDLE;
        end
      end

      default: begin
        state_nxt = D_IDLE;
      end
    endcase

    if (cand_valid_r &&
        (!best_valid_r || cand_dist_r < best_dist_r ||
         (cand_dist_r == best_dist_r && $signed(cand_poc_r) < $signed(best_poc_r)))) begin
      best_valid_nxt     = 1'b1;
      best_slot_nxt      = cand_slot_r;
      best_dist_nxt      = cand_dist_r;
      best_poc_nxt       = cand_poc_r;
      best_generated_nxt = cand_generated_r;
    end

    if (i_insert) begin
      dpb_nxt[i_insert_slot] = i_insert_entry;
    end

    // after a load or insert of the same cycle
    if (i_mark) begin
      for (int s = 0; s < DPB_SIZE; s++) begin
        if (dpb_nxt[s].valid && dpb_nxt[s].pic_id == i_mark_id) begin
          dpb_nxt[s].damaged = 1'b1;
        end
      end
    end
  end

  assign o_entries       = dpb_r;
  assign o_missing       = missing_r;
  assign o_missing_poc   = missing_poc_r[7:0];
  assign o_finish_done   = finish_done_r;
  assign o_cur_slot      = free_slot;
  assign o_dpb_full      = !free_found;
  assign o_release_mask  = release_r;
  // a generated picture as concealment reference gives mid-grey, as no reference does
  assign o_conceal_valid = best_valid_r && !best_generated_r;
  assign o_conceal_slot  = best_slot_r;

  // damage of the pictures that the last lists use; a reference still being decoded reports its damage at
  // its completion, through its job slot
  always_comb begin
    o_uses_damaged = list_missing_r;
    o_ref_jobs     = '0;
    for (int s = 0; s < DPB_SIZE; s++) begin
      if (used_r[s]) begin
        o_uses_damaged |= dpb_r[s].damaged;
        if (i_in_flight[s]) begin
          o_ref_jobs[dpb_r[s].job] = 1'b1;
        end
      end
    end
  end
  assign o_list_done     = list_done_r;
  assign o_list0         = list0_r;
  assign o_list1         = list1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= D_IDLE;
      keep_r        <= '0;
      lt_mark_r     <= '0;
      n_before_r    <= '0;
      n_after_r     <= '0;
      n_ltc_r       <= '0;
      missing_r     <= 1'b0;
      release_r     <= '0;
      scan_r        <= '0;
      best_valid_r  <= 1'b0;
      finish_done_r <= 1'b0;
      cand_valid_r  <= 1'b0;
      list_done_r   <= 1'b0;
      wrap0_r       <= '0;
      wrap1_r       <= '0;
      used_r         <= '0;
      list_missing_r <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      keep_r        <= keep_nxt;
      lt_mark_r     <= lt_mark_nxt;
      n_before_r    <= n_before_nxt;
      n_after_r     <= n_after_nxt;
      n_ltc_r       <= n_ltc_nxt;
      missing_r     <= missing_nxt;
      release_r     <= release_nxt;
      scan_r        <= scan_nxt;
      best_valid_r  <= best_valid_nxt;
      finish_done_r <= finish_done_nxt;
      cand_valid_r  <= cand_valid_nxt;
      list_done_r   <= list_done_nxt;
      wrap0_r       <= wrap0_nxt;
      wrap1_r       <= wrap1_nxt;
      used_r         <= used_nxt;
      list_missing_r <= list_missing_nxt;
    end
  end

  // picture data and list contents are datapath, only the valid bits are reset
  always_ff @(posedge i_clk) begin
    dpb_r <= dpb_nxt;
    if (!i_rst_n) begin
      for (int s = 0; s < DPB_SIZE; s++) begin
        dpb_r[s].valid <= 1'b0;
      end
    end
    before_r      <= before_nxt;
    after_r       <= after_nxt;
    ltc_r         <= ltc_nxt;
    curr_poc_r    <= curr_poc_nxt;
    missing_poc_r <= missing_poc_nxt;
    best_slot_r   <= best_slot_nxt;
    cand_slot_r   <= scan_r;
    cand_dist_r   <= scan_dist;
    cand_poc_r    <= dpb_r[scan_r].poc;
    cand_generated_r <= dpb_r[scan_r].generated;
    best_dist_r   <= best_dist_nxt;
    best_poc_r    <= best_poc_nxt;
    best_generated_r <= best_generated_nxt;
    list0_r       <= list0_nxt;
    list1_r       <= list1_nxt;
  end

`ifndef SYNTHESIS
  function automatic logic ids_unique(input dpb_entry_t [DPB_SIZE-1:0] entries);
    for (int a = 0; a < DPB_SIZE; a++) begin
      for (int b = a + 1; b < DPB_SIZE; b++) begin
        if (entries[a].valid && !entries[a].generated && entries[b].valid && !entries[b].generated &&
            entries[a].pic_id == entries[b].pic_id) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic names_generated(input ref_entry_t [MAX_REFS-1:0] list, input logic [4:0] count);
    for (int i = 0; i < MAX_REFS; i++) begin
      if (5'(i) < count && !list[i].grey && dpb_r[list[i].slot].valid && dpb_r[list[i].slot].generated) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // a generated picture has no samples or motion in memory, so every list entry that names it is grey
  property p_generated_grey;
    @(posedge i_clk) disable iff (!i_rst_n)
      list_done_r |-> !names_generated(list0_r, i_num_l0) && !names_generated(list1_r, i_num_l1);
  endproperty
  assert property (p_generated_grey);

  property p_rps_only_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_rps_valid |-> state_r == D_IDLE;
  endproperty
  assert property (p_rps_only_idle);

  property p_curr_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) num_curr <= 5'd16;
  endproperty
  assert property (p_curr_bounded);

  property p_insert_free;
    @(posedge i_clk) disable iff (!i_rst_n) i_insert |-> !dpb_r[i_insert_slot].valid;
  endproperty
  assert property (p_insert_free);

  // picture numbers are unique across the DPB
  property p_ids_unique;
    @(posedge i_clk) disable iff (!i_rst_n)
      state_r == D_IDLE |-> (1'b1 == ids_unique(dpb_r));
  endproperty
  assert property (p_ids_unique);
`endif

endmodule
