package nv_axi_pkg;

  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W   = 4;
  localparam int unsigned AXI_LEN_W  = 8;
  localparam int unsigned MAX_BURST  = 16;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  localparam int unsigned LITE_ADDR_W = 16;
  localparam int unsigned LITE_DATA_W = 32;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // read IDs
  localparam logic [AXI_ID_W-1:0] RID_BITSTREAM = 4'd0;
  localparam logic [AXI_ID_W-1:0] RID_CONTROL   = 4'd1;
  localparam logic [AXI_ID_W-1:0] RID_MOTION    = 4'd2;
  localparam logic [AXI_ID_W-1:0] RID_REF_BASE  = 4'd8;
  localparam int unsigned NUM_REF_IDS = 8;

  // read credits
  localparam int unsigned CREDITS_BITSTREAM = 8;
  localparam int unsigned CREDITS_CONTROL   = 4;
  localparam int unsigned CREDITS_MOTION    = 4;
  localparam int unsigned CREDITS_PER_REF   = 6;

  // write IDs
  localparam logic [AXI_ID_W-1:0] WID_PICTURE = 4'd0;
  localparam logic [AXI_ID_W-1:0] WID_MOTION  = 4'd1;
  localparam logic [AXI_ID_W-1:0] WID_PARAM   = 4'd2;

  typedef logic [AXI_ADDR_W-1:0] axi_addr_t;
  typedef logic [AXI_DATA_W-1:0] axi_data_t;
  typedef logic [AXI_STRB_W-1:0] axi_strb_t;
  typedef logic [AXI_ID_W-1:0]   axi_id_t;

  // AXI4 channels (INCR bursts, full-width beats)
  typedef struct packed {
    axi_id_t                id;
    axi_addr_t              addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [2:0]             size;
    logic [1:0]             burst;
    logic [3:0]             cache;
    logic [2:0]             prot;
  } axi_ax_t;

  typedef struct packed {
    axi_data_t              data;
    axi_strb_t              strb;
    logic                   last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t                id;
    axi_resp_e              resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t                id;
    axi_data_t              data;
    axi_resp_e              resp;
    logic                   last;
  } axi_r_t;

  // requester ports of nv_axi
  //   a read is requested only with buffer space for all its beats reserved;
  //   read data has no ready, a write's data beats precede or follow its request freely
  //   and nv_axi issues AW only once every beat is buffered

  typedef struct packed {
    nv_pkg::job_t           job;
    logic [2:0]             sub_id;
    axi_addr_t              addr;
    logic [3:0]             len;
  } mem_rd_req_t;

  typedef struct packed {
    logic [2:0]             sub_id;
    axi_data_t              data;
    logic                   last;
    logic                   error;
  } mem_rd_data_t;

  typedef struct packed {
    nv_pkg::job_t           job;
    axi_addr_t              addr;
    logic [3:0]             len;
  } mem_wr_req_t;

  typedef struct packed {
    axi_data_t              data;
    axi_strb_t              strb;
    logic                   last;
  } mem_wr_data_t;

  typedef struct packed {
    logic                   error;
    logic                   dropped;
  } mem_wr_rsp_t;

  // buffer windows of a job, loaded into nv_axi for its write-bounds check
  typedef struct packed {
    axi_addr_t              luma_lo;
    axi_addr_t              luma_hi;
    axi_addr_t              chroma_lo;
    axi_addr_t              chroma_hi;
    axi_addr_t              ref_lo;
    axi_addr_t              ref_hi;
    axi_addr_t              mf_lo;
    axi_addr_t              mf_hi;
    axi_addr_t              context_lo;
    axi_addr_t              context_hi;
  } job_bounds_t;

endpackage
