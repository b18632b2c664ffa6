module nv_dbf_bank_write
  import nv_pkg::*;
  import nv_dbf_pkg::*;
#(
  parameter int unsigned LUMA_INFO_W   = 13,
  parameter int unsigned CHROMA_INFO_W = 171
) (
  // clock and reset of the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  /* verilator lint_on UNUSEDSIGNAL */
  // filter results and their positions in the working store
  input  logic                     i_luma_valid,
  input  sample_t [3:0][7:0]       i_luma_line,
  input  logic [LUMA_INFO_W-1:0]   i_luma_info,
  input  logic                     i_chroma_valid,
  input  sample_t [3:0][7:0]       i_chroma_line,
  input  logic [CHROMA_INFO_W-1:0] i_chroma_info,
  // neighbour rows and columns read at prefill
  input  logic [4:0]               i_prefill_step,
  input  logic                     i_prefill_row_luma,
  input  logic                     i_prefill_col_luma,
  input  logic                     i_prefill_row_chroma,
  input  logic                     i_prefill_col_chroma,
  input  luma_word_t [3:0]         i_row_luma,
  input  luma_word_t [3:0]         i_col_luma,
  input  chroma_word_t [3:0]       i_row_chroma,
  input  chroma_word_t [3:0]       i_col_chroma,
  // working-store bank writes
  output logic [7:0]               o_luma_wr_en,
  output logic [7:0][7:0]          o_luma_wr_addr,
  output luma_word_t [7:0]         o_luma_wr_data,
  output logic [7:0]               o_chroma_wr_en,
  output logic [7:0][5:0]          o_chroma_wr_addr,
  output chroma_word_t [7:0]       o_chroma_wr_data
);

  always_comb begin
    logic        out_vertical;
    logic [6:0]  out_row0;
    logic [4:0]  out_word0;
    logic        chroma_vertical;
    logic [5:0]  chroma_row_start;
    logic [3:0]  chroma_word_start;
    logic [3:0][1:0][1:0][2*SAMPLE_W-1:0] kept;
    logic [6:0]   row;
    logic [4:0]   word;
    luma_word_t   data;
    logic [6:0]   col_row;
    logic [5:0]   chroma_row;
    logic [3:0]   chroma_word;
    chroma_word_t chroma_data;
    logic [5:0]   chroma_col_row;
    row            = '0;
    word           = '0;
    data           = '0;
    col_row        = '0;
    chroma_row     = '0;
    chroma_word    = '0;
    chroma_data    = '0;
    chroma_col_row = '0;
    {out_vertical, out_row0, out_word0} = i_luma_info;
    {chroma_vertical, chroma_row_start, chroma_word_start, kept} = i_chroma_info;
    o_luma_wr_en     = '0;
    o_luma_wr_addr   = '0;
    o_luma_wr_data   = '0;
    o_chroma_wr_en   = '0;
    o_chroma_wr_addr = '0;
    o_chroma_wr_data = '0;
    if (i_luma_valid) begin
      for (int position = 0; position < 8; position++) begin
        if (out_vertical) begin
          row  = out_row0 + 7'(position & 3);
          word = out_word0 + 5'(position >> 2);
          data = position < 4 ? i_luma_line[position & 3][3:0] : i_luma_line[position & 3][7:4];
        end else begin
          row  = out_row0 + 7'(position);
          word = out_word0;
          for (int line = 0; line < 4; line++) begin
            data[SAMPLE_W * line +: SAMPLE_W] = i_luma_line[line][position];
          end
        end
        o_luma_wr_en[luma_bank(row[2:0], word[0])]   = 1'b1;
        o_luma_wr_addr[luma_bank(row[2:0], word[0])] = luma_addr(row, word);
        o_luma_wr_data[luma_bank(row[2:0], word[0])] = data;
      end
    end else if (i_prefill_row_luma || i_prefill_col_luma) begin
      for (int index = 0; index < 4; index++) begin
        if (i_prefill_row_luma) begin
          o_luma_wr_en[luma_bank(3'(index), i_prefill_step[0])]   = 1'b1;
          o_luma_wr_addr[luma_bank(3'(index), i_prefill_step[0])] = luma_addr(7'(index), i_prefill_step);
          o_luma_wr_data[luma_bank(3'(index), i_prefill_step[0])] = i_row_luma[index];
        end
        if (i_prefill_col_luma) begin
          col_row = 7'd4 + 7'({i_prefill_step[3:0], 2'b00}) + 7'(index);
          o_luma_wr_en[luma_bank(col_row[2:0], 1'b0)]   = 1'b1;
          o_luma_wr_addr[luma_bank(col_row[2:0], 1'b0)] = luma_addr(col_row, 5'd0);
          o_luma_wr_data[luma_bank(col_row[2:0], 1'b0)] = i_col_luma[index];
        end
      end
    end
    if (i_chroma_valid) begin
      for (int line = 0; line < 4; line++) begin
        for (int half = 0; half < 2; half++) begin
          if (chroma_vertical) begin
            chroma_row  = chroma_row_start + 6'(line);
            chroma_word = chroma_word_start + 4'(half);
            for (int comp = 0; comp < 2; comp++) begin
              if (half == 0) begin
                chroma_data[4 * SAMPLE_W * comp +: 2 * SAMPLE_W] = kept[line][comp][0];
                chroma_data[4 * SAMPLE_W * comp + 2 * SAMPLE_W +: SAMPLE_W] = i_chroma_line[line][4 * comp + 0];
                chroma_data[4 * SAMPLE_W * comp + 3 * SAMPLE_W +: SAMPLE_W] = i_chroma_line[line][4 * comp + 1];
              end else begin
                chroma_data[4 * SAMPLE_W * comp +: SAMPLE_W] = i_chroma_line[line][4 * comp + 2];
                chroma_data[4 * SAMPLE_W * comp + SAMPLE_W +: SAMPLE_W] = i_chroma_line[line][4 * comp + 3];
                chroma_data[4 * SAMPLE_W * comp + 2 * SAMPLE_W +: 2 * SAMPLE_W] = kept[line][comp][1];
              end
            end
            o_chroma_wr_en[chroma_bank(chroma_row[1:0], chroma_word[0])]   = 1'b1;
            o_chroma_wr_addr[chroma_bank(chroma_row[1:0], chroma_word[0])] = chroma_addr(chroma_row, chroma_word);
            o_chroma_wr_data[chroma_bank(chroma_row[1:0], chroma_word[0])] = chroma_data;
          end else if (half == 0) begin
            // horizontal: output line l is column l of the chroma_word, position i its chroma_row
            chroma_row  = chroma_row_start + 6'(line);
            chroma_word = chroma_word_start;
            for (int comp = 0; comp < 2; comp++) begin
              for (int column = 0; column < 4; column++) begin
                chroma_data[4 * SAMPLE_W * comp + SAMPLE_W * column +: SAMPLE_W] = i_chroma_line[column][4 * comp + line];
              end
            end
            o_chroma_wr_en[chroma_bank(chroma_row[1:0], chroma_word[0])]   = 1'b1;
            o_chroma_wr_addr[chroma_bank(chroma_row[1:0], chroma_word[0])] = chroma_addr(chroma_row, chroma_word);
            o_chroma_wr_data[chroma_bank(chroma_row[1:0], chroma_word[0])] = chroma_data;
          end
        end
      end
    end else if (i_prefill_row_chroma || i_prefill_col_chroma) begin
      for (int index = 0; index < 4; index++) begin
        if (i_prefill_row_chroma) begin
          o_chroma_wr_en[chroma_bank(2'(index), i_prefill_step[0])]   = 1'b1;
          o_chroma_wr_addr[chroma_bank(2'(index), i_prefill_step[0])] = chroma_addr(6'(index), i_prefill_step[3:0]);
          o_chroma_wr_data[chroma_bank(2'(index), i_prefill_step[0])] = i_row_chroma[index];
        end
        if (i_prefill_col_chroma) begin
          chroma_col_row = 6'd4 + 6'({i_prefill_step[4:1], 2'b00}) + 6'(index);
          o_chroma_wr_en[chroma_bank(chroma_col_row[1:0], 1'b0)]   = 1'b1;
          o_chroma_wr_addr[chroma_bank(chroma_col_row[1:0], 1'b0)] = chroma_addr(chroma_col_row, 4'd0);
          o_chroma_wr_data[chroma_bank(chroma_col_row[1:0], 1'b0)] = i_col_chroma[index];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // filter results and prefill data never meet in one cycle, because prefill ends before the first issue
  property p_luma_alone;
    @(posedge i_clk) disable iff (!i_rst_n) i_luma_valid |-> !(i_prefill_row_luma || i_prefill_col_luma);
  endproperty
  assert property (p_luma_alone);

  property p_chroma_alone;
    @(posedge i_clk) disable iff (!i_rst_n) i_chroma_valid |-> !(i_prefill_row_chroma || i_prefill_col_chroma);
  endproperty
  assert property (p_chroma_alone);
`endif

endmodule
