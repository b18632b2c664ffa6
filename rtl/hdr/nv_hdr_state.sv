module nv_hdr_state
  import nv_pkg::*;
  import nv_hdr_pkg::*;
#(
  parameter int unsigned NUM_STREAMS = 16
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic                        i_load_start,
  input  logic                        i_store_start,
  input  stream_t                     i_stream,
  input  logic                        i_fresh,
  input  stream_misc_t                i_misc,
  input  dpb_entry_t [DPB_SIZE-1:0]   i_entries,
  input  sps_rec_t                    i_held,
  output logic                        o_busy,
  output logic                        o_done,
  output logic                        o_clear,
  output logic                        o_misc_valid,
  output stream_misc_t                o_misc,
  output logic                        o_entry_valid,
  output slot_t                       o_entry_slot,
  output dpb_entry_t                  o_entry,
  output logic                        o_held_valid,
  output sps_rec_t                    o_held
);

  // the stream state, its DPB entries and the main fields of its active SPS
  localparam int unsigned WORDS_PER_STREAM = DPB_SIZE + 2;
  localparam int unsigned DEPTH            = NUM_STREAMS * WORDS_PER_STREAM;
  localparam int unsigned AW               = $clog2(DEPTH);
  localparam int unsigned STREAM_IDX_W     = NUM_STREAMS > 1 ? $clog2(NUM_STREAMS) : 1;

  typedef enum logic [1:0] {
    T_IDLE,
    T_LOAD,
    T_STORE
  } state_e;

  state_e                   state_r;
  state_e                   state_nxt;
  logic [4:0]               index_r;
  logic [4:0]               index_nxt;
  logic                     read_valid_r;
  logic                     read_valid_nxt;
  logic [4:0]               read_index_r;
  logic [4:0]               read_index_nxt;
  stream_t                  stream_r;
  stream_t                  stream_nxt;
  logic [NUM_STREAMS-1:0]   written_r;
  logic [NUM_STREAMS-1:0]   written_nxt;
  logic                     done_r;
  logic                     done_nxt;
  logic                     fresh_r;
  logic                     fresh_nxt;

  logic                     ram_en;
  logic                     ram_we;
  logic [AW-1:0]            ram_addr;
  logic [STATE_W-1:0]       ram_wdata;
  logic [STATE_W-1:0]       ram_rdata;
  logic [AW-1:0]            stream_base;

  assign stream_base = AW'(stream_r) * AW'(WORDS_PER_STREAM);

  always_comb begin
    state_nxt      = state_r;
    index_nxt      = index_r;
    read_valid_nxt = 1'b0;
    read_index_nxt = index_r;
    stream_nxt     = stream_r;
    written_nxt    = written_r;
    done_nxt       = 1'b0;
    fresh_nxt      = fresh_r;
    ram_en         = 1'b0;
    ram_we         = 1'b0;
    ram_addr       = stream_base + AW'(index_r);
    ram_wdata      = index_r == '0 ? STATE_W'(i_misc) :
                     index_r == 5'(DPB_SIZE + 1) ? STATE_W'(i_held) : STATE_W'(i_entries[4'(index_r - 5'd1)]);
    o_clear        = 1'b0;

    case (state_r)
      T_IDLE: begin
        index_nxt  = '0;
        stream_nxt = i_stream;
        if (i_load_start) begin
          // a stream never stored starts empty; a new sequence still loads its pictures so that their numbers
          // can be released, and the parser then drops them
          fresh_nxt = i_fresh;
          if (!written_r[STREAM_IDX_W'(i_stream)]) begin
            o_clear  = 1'b1;
            done_nxt = 1'b1;
          end else begin
            state_nxt = T_LOAD;
          end
        end else if (i_store_start) begin
          state_nxt = T_STORE;
        end
      end

      T_LOAD: begin
        if (index_r != 5'(WORDS_PER_STREAM)) begin
          ram_en         = 1'b1;
          read_valid_nxt = 1'b1;
          index_nxt      = index_r + 5'd1;
        end else if (!read_valid_r) begin
          done_nxt  = 1'b1;
          state_nxt = T_IDLE;
        end
      end

      T_STORE: begin
        ram_en    = 1'b1;
        ram_we    = 1'b1;
        index_nxt = index_r + 5'd1;
        if (index_r == 5'(WORDS_PER_STREAM - 1)) begin
          written_nxt[STREAM_IDX_W'(stream_r)] = 1'b1;
          done_nxt  = 1'b1;
          state_nxt = T_IDLE;
        end
      end

      default: begin
        state_nxt = T_IDLE;
      end
    endcase
  end

  nv_ram_1p #(
    .WIDTH(STATE_W),
    .DEPTH(DEPTH)
  ) u_state_ram (
    .i_clk(i_clk),
    .i_en(ram_en),
    .i_we(ram_we),
    .i_addr(ram_addr),
    .i_wdata(ram_wdata),
    .o_rdata(ram_rdata)
  );

  assign o_busy        = state_r != T_IDLE;
  assign o_done        = done_r;
  assign o_misc_valid  = read_valid_r && read_index_r == '0 && !fresh_r;
  assign o_misc        = stream_misc_t'(ram_rdata[MISC_W-1:0]);
  assign o_entry_valid = read_valid_r && read_index_r != '0 && read_index_r != 5'(DPB_SIZE + 1);
  assign o_entry_slot  = slot_t'(read_index_r - 5'd1);
  assign o_entry       = dpb_entry_t'(ram_rdata[$bits(dpb_entry_t)-1:0]);
  assign o_held_valid  = read_valid_r && read_index_r == 5'(DPB_SIZE + 1) && !fresh_r;
  assign o_held        = sps_rec_t'(ram_rdata[$bits(sps_rec_t)-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= T_IDLE;
      index_r      <= '0;
      read_valid_r <= 1'b0;
      read_index_r <= '0;
      written_r    <= '0;
      done_r       <= 1'b0;
      stream_r     <= '0;
      fresh_r      <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      index_r      <= index_nxt;
      read_valid_r <= read_valid_nxt;
      read_index_r <= read_index_nxt;
      written_r    <= written_nxt;
      done_r       <= done_nxt;
      stream_r     <= stream_nxt;
      fresh_r      <= fresh_nxt;
    end
  end

`ifndef SYNTHESIS
  property p_stream_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) (i_load_start || i_store_start) |-> 32'(i_stream) < NUM_STREAMS;
  endproperty
  assert property (p_stream_in_range);

  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) (i_load_start || i_store_start) |-> state_r == T_IDLE;
  endproperty
  assert property (p_start_idle);
`endif

endmodule
