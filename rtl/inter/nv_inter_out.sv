module nv_inter_out
  import nv_pkg::*;
  import nv_inter_pkg::*;
(
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,
  input  logic                                  i_job_valid,
  output logic                                  o_job_pop,
  input  out_job_t                              i_job,
  input  logic [PU_WINDOW-1:0]                  i_luma_done,
  input  logic [PU_WINDOW-1:0]                  i_chroma_done,
  output logic                                  o_free,
  output logic [PU_SLOT_W-1:0]                  o_free_slot,
  output logic [6:0]                            o_free_rows,
  output logic                                  o_luma_rd_en,
  output logic [$clog2(FINAL_LUMA_DEPTH)-1:0]   o_luma_rd_addr,
  input  logic [LANES*SAMPLE_W-1:0]             i_luma_rd_data,
  output logic                                  o_chroma_rd_en,
  output logic [$clog2(FINAL_CHROMA_DEPTH)-1:0] o_chroma_rd_addr,
  input  logic [LANES*SAMPLE_W-1:0]             i_chroma_rd_data,
  output logic                                  o_push,
  input  logic                                  i_ready,
  output ipred_rec_t                            o_data
);

  // framing records and PU headers in order, then the PU's samples once both planes are finished
  typedef enum logic [1:0] {
    O_IDLE,
    O_WAIT,
    O_PLANE
  } out_state_e;

  out_state_e           out_state_r;
  ipred_pu_t            out_pu_r;
  logic [PU_SLOT_W-1:0] out_slot_r;
  logic [4:0]           out_base_r;
  logic                 out_chroma_r;
  logic [5:0]           out_row_r;
  logic [2:0]           out_strip_r;
  logic                 o1_valid_r;
  logic                 o1_last_r;
  logic                 o1_chroma_r;
  logic [5:0]           o1_row_r;
  logic [2:0]           o1_strip_r;
  logic                 out_stall;
  logic                 out_issue;
  logic [5:0]           out_rows;
  logic [2:0]           out_strips;
  logic                 out_last;
  logic                 plane_finish;
  logic                 read_chroma;
  logic [5:0]           read_row;
  logic [2:0]           read_strip;

  assign out_rows     = out_chroma_r ? 6'((out_pu_r.h >> 1) - 1'b1) : 6'(out_pu_r.h - 1'b1);
  assign out_strips   = 3'((out_pu_r.w - 1'b1) >> 3);
  assign out_stall    = o1_valid_r && !i_ready;
  assign out_issue    = out_state_r == O_PLANE && !(o1_valid_r && o1_last_r) && !out_stall;
  assign out_last     = out_row_r == out_rows && out_strip_r == out_strips;
  assign plane_finish = o1_valid_r && o1_last_r && i_ready;

  // a stalled beat is read again so the RAM output always holds the beat on offer
  assign read_chroma = out_stall ? o1_chroma_r : out_chroma_r;
  assign read_row    = out_stall ? o1_row_r : out_row_r;
  assign read_strip  = out_stall ? o1_strip_r : out_strip_r;

  assign o_luma_rd_en     = (out_issue || out_stall) && !read_chroma;
  assign o_luma_rd_addr   = {7'(7'(read_row) + {out_base_r, 2'b0}), read_strip};
  assign o_chroma_rd_en   = (out_issue || out_stall) && read_chroma;
  assign o_chroma_rd_addr = {6'(read_row + {out_base_r, 1'b0}), read_strip};

  always_comb begin
    o_job_pop = 1'b0;
    o_push    = 1'b0;
    o_data    = '0;
    if (out_state_r == O_IDLE && i_job_valid && i_ready) begin
      o_job_pop = 1'b1;
      o_push    = 1'b1;
      o_data    = i_job.rec;
    end else if (o1_valid_r && i_ready) begin
      o_push           = 1'b1;
      o_data.kind      = K_DATA;
      o_data.beat_kind = IPRED_SAMPLE;
      o_data.payload   = SAMPLE_PAYLOAD_W'(o1_chroma_r ? i_chroma_rd_data : i_luma_rd_data);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_state_r  <= O_IDLE;
      out_chroma_r <= 1'b0;
      o1_valid_r   <= 1'b0;
      o1_last_r    <= 1'b0;
    end else begin
      case (out_state_r)
        O_IDLE: begin
          if (o_job_pop && i_job.is_pu) begin
            out_state_r  <= O_WAIT;
            out_chroma_r <= 1'b0;
          end
        end
        O_WAIT: begin
          if (i_luma_done[out_slot_r] && i_chroma_done[out_slot_r]) begin
            out_state_r <= O_PLANE;
          end
        end
        O_PLANE: begin
          if (plane_finish) begin
            out_state_r  <= out_chroma_r ? O_IDLE : O_PLANE;
            out_chroma_r <= !out_chroma_r;
          end
        end
        default: out_state_r <= O_IDLE;
      endcase
      if (!out_stall) begin
        o1_valid_r <= out_issue;
        o1_last_r  <= out_issue && out_last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_job_pop) begin
      out_pu_r   <= ipred_pu_t'(i_job.rec.payload[$bits(ipred_pu_t)-1:0]);
      out_slot_r <= i_job.pu_slot;
      out_base_r <= i_job.pu_base;
    end
    if (out_state_r != O_PLANE || plane_finish) begin
      out_row_r   <= '0;
      out_strip_r <= '0;
    end else if (out_issue) begin
      if (out_strip_r == out_strips) begin
        out_strip_r <= '0;
        out_row_r   <= out_row_r + 1'b1;
      end else begin
        out_strip_r <= out_strip_r + 1'b1;
      end
    end
    if (out_issue) begin
      o1_chroma_r <= out_chroma_r;
      o1_row_r    <= out_row_r;
      o1_strip_r  <= out_strip_r;
    end
  end

  assign o_free      = plane_finish && o1_chroma_r;
  assign o_free_slot = out_slot_r;
  assign o_free_rows = out_pu_r.h;

  logic unused_bits;
  assign unused_bits = ^{out_pu_r.x, out_pu_r.y, out_pu_r.last_in_cu};

`ifndef SYNTHESIS
  // the register slice takes a beat only when it has room
  property p_push_ready;
    @(posedge i_clk) disable iff (!i_rst_n) o_push |-> i_ready;
  endproperty
  assert property (p_push_ready);
`endif

endmodule
