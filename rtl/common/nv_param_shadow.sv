module nv_param_shadow
  import nv_pkg::*;
#(
  parameter int unsigned RECORD_W = $bits(pic_param_t)
) (
  input  logic                   i_clk,
  input  logic                   i_wr,
  input  logic [PARAM_IDX_W-1:0] i_index,
  input  logic [PARAM_W-1:0]     i_word,
  output logic [RECORD_W-1:0]    o_record
);

  localparam int unsigned BEATS = (RECORD_W + PARAM_W - 1) / PARAM_W;

  // The last beat of a record runs past its top, so every beat is kept whole and the record is cut from the
  // bottom. A beat whose index lies past the record is dropped.
  logic [BEATS-1:0][PARAM_W-1:0] beats_r;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [BEATS*PARAM_W-1:0] bits;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BEATS; b++) begin
      if (i_wr && i_index == PARAM_IDX_W'(b)) begin
        beats_r[b] <= i_word;
      end
    end
  end

  assign bits     = beats_r;
  assign o_record = bits[RECORD_W-1:0];

`ifndef SYNTHESIS
  // every beat of the record must have an index of its own
  if (BEATS > 2 ** PARAM_IDX_W) begin : g_index_check
    $error("nv_param_shadow: %0d beats do not fit PARAM_IDX_W", BEATS);
  end
`endif

endmodule
