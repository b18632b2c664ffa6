package nv_bsdma_pkg;

  localparam int unsigned LANES = 4;
  localparam int unsigned BYTE_IDX_W = $clog2(nv_axi_pkg::BEAT_BYTES);
  localparam int unsigned LEN_W = 32;
  localparam int unsigned DESC_CNT_W = $clog2(nv_pkg::MAX_DESCRIPTORS + 1);

  // detail codes of the BUS records raised by the unit
  localparam logic [7:0] DETAIL_DESC_ERROR = 8'h01;
  localparam logic [7:0] DETAIL_DATA_ERROR = 8'h02;
  localparam logic [7:0] DETAIL_DESC_LIMIT = 8'h03;

  // descriptor fields, byte k of the beat at bits [8*k +: 8]
  localparam int unsigned DESC_ADDR_LSB = 0;
  localparam int unsigned DESC_LEN_LSB = 64;
  localparam int unsigned DESC_FLAG_LSB = 96;
  localparam int unsigned DESC_NEXT_LSB = 128;

  // raw beat queue entry: data bytes lo..hi of the beat, or a job-end marker
  typedef struct packed {
    logic                  marker;
    nv_pkg::job_t          job;
    logic [BYTE_IDX_W-1:0] lo;
    logic [BYTE_IDX_W-1:0] hi;
    nv_axi_pkg::axi_data_t data;
  } beat_t;

  // up to four stream bytes, the first in bits [7:0]
  typedef struct packed {
    logic               marker;
    nv_pkg::job_t       job;
    logic [2:0]         count;
    logic [8*LANES-1:0] bytes;
  } lanes_t;

  // output of the start-code and emulation-prevention stage, applied in field order:
  // bytes of the open NAL unit, close, open of the next one, job end
  typedef struct packed {
    nv_pkg::job_t                job;
    logic [2:0]                  count;
    logic [8*LANES-1:0]          bytes;
    logic [LANES-1:0]            epb;
    logic [1:0]                  pending_zeros;
    logic                        close;
    logic                        open;
    logic [nv_pkg::OFFSET_W-1:0] nal_offset;
    logic                        job_end;
  } nal_rec_t;

endpackage
