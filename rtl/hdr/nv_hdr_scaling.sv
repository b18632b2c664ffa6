module nv_hdr_scaling
  import nv_hdr_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_start,
  input  logic                     i_default,
  input  logic                     i_abort,
  input  logic [PS_RAM_AW-1:0]     i_base,
  output logic                     o_busy,
  output logic                     o_done,
  output logic                     o_fail,
  output logic [7:0]               o_fail_detail,
  // field reader
  output rd_req_t                  o_rd,
  /* verilator lint_off UNUSEDSIGNAL */
  input  rd_rsp_t                  i_rd,
  /* verilator lint_on UNUSEDSIGNAL */
  // record being built in the parameter-set RAM
  output logic                     o_ram_en,
  output logic                     o_ram_we,
  output logic [PS_RAM_AW-1:0]     o_ram_addr,
  output word_t                    o_ram_wdata,
  input  word_t                    i_ram_rdata
);

  typedef enum logic [3:0] {
    C_IDLE,
    C_MODE,
    C_DELTA,
    C_DC,
    C_COEF,
    C_COPY_A,
    C_COPY_B,
    C_COPY_C,
    C_STORE_A,
    C_STORE_B,
    C_NEXT,
    C_DC_WORD
  } scaling_state_e;

  scaling_state_e          state_r;
  scaling_state_e          state_nxt;
  logic                    scaling_default_r;
  logic                    scaling_default_nxt;
  logic [1:0]              size_id_r;
  logic [1:0]              size_id_nxt;
  logic [2:0]              matrix_id_r;
  logic [2:0]              matrix_id_nxt;
  logic [2:0]              ref_matrix_r;
  logic [2:0]              ref_matrix_nxt;
  logic [6:0]              count_r;
  logic [6:0]              count_nxt;
  logic [63:0][7:0]        mat_r;
  logic [63:0][7:0]        mat_nxt;
  logic [15:0][7:0]        pair_r;
  logic [15:0][7:0]        pair_nxt;
  logic [7:0][7:0]         dc_r;
  logic [7:0][7:0]         dc_nxt;
  logic [7:0]              next_coef_r;
  logic [7:0]              next_coef_nxt;
  logic                    done_r;
  logic                    done_nxt;
  logic                    rd_taken_r;
  logic [31:0]             rd_value_r;

  logic                    fail;
  logic [6:0]              coef_num;
  logic [4:0]              scaling_word;
  logic [4:0]              ref_word;
  logic [7:0]              coef_sum;
  logic [2:0]              dc_index;
  logic [2:0]              ref_dc_index;

  assign coef_num     = size_id_r == 2'd0 ? 7'd16 : 7'd64;
  assign dc_index     = size_id_r == 2'd3 ? (matrix_id_r == 3'd3 ? 3'd7 : 3'd6) : matrix_id_r;
  assign ref_dc_index = size_id_r == 2'd3 ? 3'd6 : ref_matrix_r;
  assign coef_sum     = next_coef_r + rd_value_r[7:0];

  // word of the coded lists that holds the current matrix
  always_comb begin
    case (size_id_r)
      2'd0:    scaling_word = 5'(matrix_id_r >> 1);
      2'd1:    scaling_word = 5'd3 + 5'({matrix_id_r, 1'b0});
      2'd2:    scaling_word = 5'd15 + 5'({matrix_id_r, 1'b0});
      default: scaling_word = matrix_id_r == 3'd0 ? 5'd27 : 5'd29;
    endcase
  end

  always_comb begin
    case (size_id_r)
      2'd0:    ref_word = 5'(ref_matrix_r >> 1);
      2'd1:    ref_word = 5'd3 + 5'({ref_matrix_r, 1'b0});
      2'd2:    ref_word = 5'd15 + 5'({ref_matrix_r, 1'b0});
      default: ref_word = 5'd27;
    endcase
  end

  // default lists of Table 7-6, in coded order
  function automatic logic [7:0] default_coef(input logic intra, input logic [5:0] i);
    logic [63:0][7:0] intra_list;
    logic [63:0][7:0] inter_list;
    intra_list = {8'd115, 8'd88, 8'd88, 8'd65, 8'd70, 8'd65, 8'd47, 8'd54, 8'd54, 8'd47, 8'd36, 8'd41,
                  8'd44, 8'd41, 8'd36, 8'd29, 8'd31, 8'd35, 8'd35, 8'd31, 8'd29, 8'd25, 8'd25, 8'd27,
                  8'd30, 8'd27, 8'd25, 8'd25, 8'd24, 8'd22, 8'd22, 8'd24, 8'd24, 8'd22, 8'd22, 8'd24,
                  8'd21, 8'd19, 8'd20, 8'd21, 8'd20, 8'd19, 8'd21, 8'd18, 8'd17, 8'd18, 8'd18, 8'd17,
                  8'd18, 8'd17, 8'd16, 8'd17, 8'd16, 8'd17, 8'd16, 8'd16, 8'd16, 8'd16, 8'd16, 8'd16,
                  8'd16, 8'd16, 8'd16, 8'd16};
    inter_list = {8'd91, 8'd71, 8'd71, 8'd54, 8'd54, 8'd54, 8'd41, 8'd41, 8'd41, 8'd41, 8'd33, 8'd33,
                  8'd33, 8'd33, 8'd33, 8'd28, 8'd28, 8'd28, 8'd28, 8'd28, 8'd28, 8'd25, 8'd25, 8'd25,
                  8'd25, 8'd25, 8'd25, 8'd25, 8'd24, 8'd24, 8'd24, 8'd24, 8'd24, 8'd24, 8'd24, 8'd24,
                  8'd20, 8'd20, 8'd20, 8'd20, 8'd20, 8'd20, 8'd20, 8'd18, 8'd18, 8'd18, 8'd18, 8'd18,
                  8'd18, 8'd17, 8'd17, 8'd17, 8'd17, 8'd17, 8'd16, 8'd16, 8'd16, 8'd16, 8'd16, 8'd16,
                  8'd16, 8'd16, 8'd16, 8'd16};
    return intra ? intra_list[i] : inter_list[i];
  endfunction

  always_comb begin
    state_nxt           = state_r;
    scaling_default_nxt = scaling_default_r;
    size_id_nxt         = size_id_r;
    matrix_id_nxt       = matrix_id_r;
    ref_matrix_nxt      = ref_matrix_r;
    count_nxt           = count_r;
    mat_nxt             = mat_r;
    pair_nxt            = pair_r;
    dc_nxt              = dc_r;
    next_coef_nxt       = next_coef_r;
    done_nxt            = 1'b0;
    fail                = 1'b0;
    o_rd     = '{valid: 1'b0, kind: RD_U, width: 6'd1, cont: 1'b0};
    o_ram_en            = 1'b0;
    o_ram_we            = 1'b0;
    o_ram_addr          = '0;
    o_ram_wdata         = '0;

    // an element is used from a register in the cycle after the reader's done, to keep the reader's decode
    // out of the matrix updates, and no element is requested in that cycle
    case (state_r)
      C_IDLE: begin
        if (i_start) begin
          scaling_default_nxt = i_default;
          size_id_nxt         = '0;
          matrix_id_nxt       = '0;
          state_nxt           = C_MODE;
        end
      end

      C_MODE: begin
        if (scaling_default_r) begin
          for (int i = 0; i < 64; i++) begin
            mat_nxt[i] = size_id_r == 2'd0 ? 8'd16 : default_coef(matrix_id_r < 3'd3, 6'(i));
          end
          dc_nxt[dc_index] = 8'd16;
          state_nxt = C_STORE_A;
        end else begin
          o_rd.valid = !rd_taken_r;
          if (rd_taken_r) begin
            next_coef_nxt = 8'd8;
            count_nxt     = '0;
            state_nxt     = rd_value_r[0] ? (size_id_r > 2'd1 ? C_DC : C_COEF) : C_DELTA;
          end
        end
      end
      C_DELTA: begin
        o_rd.valid = !rd_taken_r;
        o_rd.kind  = RD_UE;
        if (rd_taken_r) begin
          fail = rd_value_r > (size_id_r == 2'd3 ? (matrix_id_r == 3'd3 ? 32'd1 : 32'd0) : 32'(matrix_id_r));
          if (rd_value_r == '0) begin
            for (int i = 0; i < 64; i++) begin
              mat_nxt[i] = size_id_r == 2'd0 ? 8'd16 : default_coef(matrix_id_r < 3'd3, 6'(i));
            end
            dc_nxt[dc_index] = 8'd16;
            state_nxt = C_STORE_A;
          end else begin
            ref_matrix_nxt = size_id_r == 2'd3 ? 3'd0 : matrix_id_r - rd_value_r[2:0];
            state_nxt      = C_COPY_A;
          end
        end
      end
      C_DC: begin
        o_rd.valid = !rd_taken_r;
        o_rd.kind  = RD_SE;
        if (rd_taken_r) begin
          fail = $signed(rd_value_r) < -32'sd7 || $signed(rd_value_r) > 32'sd247;
          dc_nxt[dc_index] = rd_value_r[7:0] + 8'd8;
          next_coef_nxt    = rd_value_r[7:0] + 8'd8;
          state_nxt        = C_COEF;
        end
      end
      C_COEF: begin
        o_rd.valid = !rd_taken_r;
        o_rd.kind  = RD_SE;
        if (rd_taken_r) begin
          fail = $signed(rd_value_r) < -32'sd128 || $signed(rd_value_r) > 32'sd127 || coef_sum == '0;
          mat_nxt[count_r[5:0]] = coef_sum;
          next_coef_nxt = coef_sum;
          count_nxt     = count_r + 7'd1;
          if (count_r + 7'd1 == coef_num) begin
            state_nxt = C_STORE_A;
          end
        end
      end
      // copy of a reference matrix from the record being built
      C_COPY_A: begin
        dc_nxt[dc_index] = dc_r[ref_dc_index];
        if (size_id_r == 2'd0 && matrix_id_r[0] && ref_matrix_r == matrix_id_r - 3'd1) begin
          for (int i = 0; i < 16; i++) begin
            mat_nxt[i] = pair_r[i];
          end
          state_nxt = C_STORE_A;
        end else begin
          o_ram_en   = 1'b1;
          o_ram_addr = i_base + PS_RAM_AW'(ref_word);
          state_nxt  = C_COPY_B;
        end
      end
      C_COPY_B: begin
        if (size_id_r == 2'd0) begin
          for (int i = 0; i < 16; i++) begin
            mat_nxt[i] = i_ram_rdata[8*(16*32'(ref_matrix_r[0]) + i) +: 8];
          end
          state_nxt = C_STORE_A;
        end else begin
          for (int i = 0; i < 32; i++) begin
            mat_nxt[i] = i_ram_rdata[8*i +: 8];
          end
          o_ram_en   = 1'b1;
          o_ram_addr = i_base + PS_RAM_AW'(ref_word) + 1'b1;
          state_nxt  = C_COPY_C;
        end
      end
      C_COPY_C: begin
        for (int i = 0; i < 32; i++) begin
          mat_nxt[32 + i] = i_ram_rdata[8*i +: 8];
        end
        state_nxt = C_STORE_A;
      end
      C_STORE_A: begin
        if (size_id_r == 2'd0) begin
          if (matrix_id_r[0]) begin
            o_ram_en    = 1'b1;
            o_ram_we    = 1'b1;
            o_ram_addr  = i_base + PS_RAM_AW'(scaling_word);
            o_ram_wdata = {128'(mat_r[15:0]), 128'(pair_r)};
          end else begin
            pair_nxt = mat_r[15:0];
          end
          state_nxt = C_NEXT;
        end else begin
          o_ram_en    = 1'b1;
          o_ram_we    = 1'b1;
          o_ram_addr  = i_base + PS_RAM_AW'(scaling_word);
          o_ram_wdata = word_t'(mat_r[31:0]);
          state_nxt   = C_STORE_B;
        end
      end
      C_STORE_B: begin
        o_ram_en    = 1'b1;
        o_ram_we    = 1'b1;
        o_ram_addr  = i_base + PS_RAM_AW'(scaling_word) + 1'b1;
        o_ram_wdata = word_t'(mat_r[63:32]);
        state_nxt   = C_NEXT;
      end
      C_NEXT: begin
        if (size_id_r == 2'd3 ? matrix_id_r == 3'd3 : matrix_id_r == 3'd5) begin
          matrix_id_nxt = '0;
          if (size_id_r == 2'd3) begin
            state_nxt = C_DC_WORD;
          end else begin
            size_id_nxt = size_id_r + 2'd1;
            state_nxt   = C_MODE;
          end
        end else begin
          matrix_id_nxt = size_id_r == 2'd3 ? 3'd3 : matrix_id_r + 3'd1;
          state_nxt     = C_MODE;
        end
      end
      C_DC_WORD: begin
        o_ram_en    = 1'b1;
        o_ram_we    = 1'b1;
        o_ram_addr  = i_base + PS_RAM_AW'(5'd31);
        o_ram_wdata = word_t'(dc_r);
        done_nxt    = 1'b1;
        state_nxt   = C_IDLE;
      end

      default: begin
        state_nxt = C_IDLE;
      end
    endcase

    if (fail || i_abort) begin
      state_nxt = C_IDLE;
    end
  end

  assign o_busy        = state_r != C_IDLE;
  assign o_done        = done_r;
  assign o_fail        = fail && state_r != C_IDLE;
  assign o_fail_detail = 8'(state_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= C_IDLE;
      done_r            <= 1'b0;
      scaling_default_r <= 1'b0;
      size_id_r         <= '0;
      matrix_id_r       <= '0;
      count_r           <= '0;
      rd_taken_r        <= 1'b0;
    end else begin
      state_r           <= state_nxt;
      done_r            <= done_nxt;
      scaling_default_r <= scaling_default_nxt;
      size_id_r         <= size_id_nxt;
      matrix_id_r       <= matrix_id_nxt;
      count_r           <= count_nxt;
      rd_taken_r        <= o_rd.valid && i_rd.done;
    end
  end

  always_ff @(posedge i_clk) begin
    ref_matrix_r <= ref_matrix_nxt;
    mat_r        <= mat_nxt;
    pair_r       <= pair_nxt;
    dc_r         <= dc_nxt;
    next_coef_r  <= next_coef_nxt;
    rd_value_r   <= i_rd.value;
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == C_IDLE;
  endproperty
  assert property (p_start_idle);

  property p_matrix_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) state_r != C_IDLE |-> matrix_id_r <= 3'd5;
  endproperty
  assert property (p_matrix_in_range);
`endif

endmodule
