package nv_sao_pkg;

  import nv_pkg::*;

  // the window holds three rows of 72 samples: luma, or chroma as Cb, Cr pairs
  localparam int unsigned LANES = 72;

  // what SAO needs of one CTB: parameters, the blocks it leaves alone, and its slice and tile
  typedef struct packed {
    sao_param_t  sao;
    logic [63:0] keep;
    ctb_addr_t   slice_addr_rs;
    ctb_addr_t   addr_ts;
    logic        lf_across_slices;
    logic [8:0]  tile_idx;
  } ctb_sao_t;

  // a column-memory entry: the CTB and the CTB above it, for the CTB to the right
  typedef struct packed {
    ctb_sao_t ctb;
    ctb_sao_t above;
  } left_entry_t;

  // from the SAO engine to the picture writer: a row header with the row's length, its samples in
  // beats of up to 8 (chroma interleaved Cb, Cr), watermark marks and the picture's end
  typedef enum logic [1:0] {
    OUT_ROW     = 2'd0,
    OUT_SAMPLES = 2'd1,
    OUT_MARK    = 2'd2,
    OUT_PIC_END = 2'd3
  } out_kind_e;

  typedef struct packed {
    out_kind_e             kind;
    logic                  chroma;
    // the row's right end may wait for the next CTB of the row
    logic                  hold;
    logic [Y_W:0]          y;
    logic [X_W-1:0]        x;
    logic [7:0]            count;
    sample_t [7:0] sample;
  } out_beat_t;

  // byte commands of a writer: a segment (start address and length), its data in chunks, watermark marks
  // and the picture's end
  localparam int unsigned CHUNK_BYTES = 16;

  typedef enum logic [1:0] {
    WR_SEGMENT = 2'd0,
    WR_DATA    = 2'd1,
    WR_MARK    = 2'd2,
    WR_END     = 2'd3
  } wr_kind_e;

  typedef struct packed {
    wr_kind_e                    kind;
    addr_t                       addr;
    logic [7:0]                  length;
    logic [4:0]                  bytes;
    logic [CHUNK_BYTES-1:0][7:0] data;
    logic [Y_W:0]                rows;
  } wr_cmd_t;

  // what the writers need of a picture
  typedef struct packed {
    job_t               job;
    addr_t              luma_base;
    addr_t              chroma_base;
    addr_t              mf_base;
    addr_t              ref_luma_base;
    addr_t              ref_chroma_base;
    pitch_t             pitch;
    logic               p010;
    logic [3:0]         bit_depth_luma;
    logic [3:0]         bit_depth_chroma;
    logic [X_W-1:0]     width;
    logic [Y_W-1:0]     height;
    logic [CTB_X_W-1:0] width_ctbs;
    logic [2:0]         log2_ctb;
  } pic_out_t;

endpackage
