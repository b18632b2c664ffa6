module nv_hdr_psw
  import nv_pkg::*;
  import nv_hdr_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_start,
  input  logic                  i_is_sps,
  input  addr_t                 i_slot_base,
  input  logic [6:0]            i_num_st_rps,
  input  logic                  i_sps_scaling,
  input  logic                  i_pps_scaling,
  output logic                  o_done,
  output logic                  o_ok,
  // record write
  output logic                  o_wr_start,
  output addr_t                 o_wr_addr,
  output logic [6:0]            o_wr_words,
  output logic [PS_RAM_AW-1:0]  o_wr_ram_base,
  input  logic                  i_mem_done,
  input  logic                  i_mem_error
);

  typedef enum logic [1:0] {
    W_IDLE,
    W_START,
    W_WAIT
  } psw_state_e;

  psw_state_e   state_r;
  psw_state_e   state_nxt;
  logic [2:0]   step_r;
  logic [2:0]   step_nxt;
  logic         mem_error_r;
  logic         mem_error_nxt;
  logic [6:0]   total_words;

  always_comb begin
    state_nxt     = state_r;
    step_nxt      = step_r;
    mem_error_nxt = mem_error_r;
    total_words   = '0;
    o_done        = 1'b0;
    o_ok          = 1'b0;
    o_wr_start    = 1'b0;
    o_wr_addr     = i_slot_base;
    o_wr_words    = '0;
    o_wr_ram_base = PS_RAM_AW'(PS_RAM_STAGE);

    case (state_r)
      W_IDLE: begin
        if (i_start) begin
          step_nxt      = '0;
          mem_error_nxt = 1'b0;
          state_nxt     = W_START;
        end
      end

      // runs of words that were built
      W_START: begin
        if (i_is_sps) begin
          case (step_r)
            3'd0: begin
              o_wr_words    = 7'(SPS_W_RPS);
              o_wr_start    = 1'b1;
            end
            3'd1: begin
              o_wr_words    = i_num_st_rps;
              o_wr_addr     = i_slot_base + ADDR_W'(SPS_W_RPS * WORD_BYTES);
              o_wr_ram_base = PS_RAM_AW'(PS_RAM_STAGE + SPS_W_RPS);
              o_wr_start    = i_num_st_rps != '0;
            end
            3'd2: begin
              o_wr_words    = 7'(SPS_W_SCALING - SPS_W_LT);
              o_wr_addr     = i_slot_base + ADDR_W'(SPS_W_LT * WORD_BYTES);
              o_wr_ram_base = PS_RAM_AW'(PS_RAM_STAGE + SPS_W_LT);
              o_wr_start    = 1'b1;
            end
            default: begin
              o_wr_words    = 7'(SCALING_WORDS);
              o_wr_addr     = i_slot_base + ADDR_W'(SPS_W_SCALING * WORD_BYTES);
              o_wr_ram_base = PS_RAM_AW'(PS_RAM_STAGE + SPS_W_SCALING);
              o_wr_start    = i_sps_scaling;
            end
          endcase
          total_words = 7'd4;
        end else begin
          if (step_r == 3'd0) begin
            o_wr_words = 7'(PPS_W_SCALING);
            o_wr_start = 1'b1;
          end else begin
            o_wr_words    = 7'(SCALING_WORDS);
            o_wr_addr     = i_slot_base + ADDR_W'(PPS_W_SCALING * WORD_BYTES);
            o_wr_ram_base = PS_RAM_AW'(PS_RAM_STAGE + PPS_W_SCALING);
            o_wr_start    = i_pps_scaling;
          end
          total_words = 7'd2;
        end
        step_nxt = step_r + 3'd1;
        if (o_wr_start) begin
          state_nxt = W_WAIT;
        end else if (7'(step_r) + 7'd1 == total_words) begin
          o_done    = 1'b1;
          o_ok      = !mem_error_r;
          state_nxt = W_IDLE;
        end
      end
      W_WAIT: begin
        if (i_mem_done) begin
          mem_error_nxt = mem_error_r || i_mem_error;
          if ((i_is_sps && step_r == 3'd4) || (!i_is_sps && step_r == 3'd2)) begin
            o_done    = 1'b1;
            o_ok      = !(mem_error_r || i_mem_error);
            state_nxt = W_IDLE;
          end else begin
            state_nxt = W_START;
          end
        end
      end


      default: begin
        state_nxt = W_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= W_IDLE;
      step_r      <= '0;
      mem_error_r <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      step_r      <= step_nxt;
      mem_error_r <= mem_error_nxt;
    end
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == W_IDLE;
  endproperty
  assert property (p_start_idle);

  // every burst is answered before the next one starts
  property p_one_run;
    @(posedge i_clk) disable iff (!i_rst_n) o_wr_start |-> state_r == W_START;
  endproperty
  assert property (p_one_run);

  property p_steps_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) state_r != W_IDLE |-> step_r <= 3'd4;
  endproperty
  assert property (p_steps_bounded);
`endif

endmodule
