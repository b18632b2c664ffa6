package tb_nv_pkg;

  // register offsets
  localparam logic [15:0] REG_ID              = 16'h0000;
  localparam logic [15:0] REG_BUILD           = 16'h0004;
  localparam logic [15:0] REG_MAX_SIZE        = 16'h0008;
  localparam logic [15:0] REG_CTRL            = 16'h0010;
  localparam logic [15:0] REG_STATUS          = 16'h0014;
  localparam logic [15:0] REG_IRQ_STATUS      = 16'h0018;
  localparam logic [15:0] REG_IRQ_ENABLE      = 16'h001C;
  localparam logic [15:0] REG_CTU_LIMIT       = 16'h0020;
  localparam logic [15:0] REG_JOB_LIMIT       = 16'h0024;
  localparam logic [15:0] REG_ERR_DROPPED     = 16'h0028;
  localparam logic [15:0] REG_JOB_W0          = 16'h0100;
  localparam logic [15:0] REG_JOB_COMMIT      = 16'h0140;
  localparam logic [15:0] REG_CTX_BASE        = 16'h0200;
  localparam logic [15:0] REG_COMP_W0         = 16'h0300;
  localparam logic [15:0] REG_COMP_POP        = 16'h0320;
  localparam logic [15:0] REG_ERR_W0          = 16'h0400;
  localparam logic [15:0] REG_ERR_POP         = 16'h0420;
  localparam logic [15:0] REG_PERF_CYCLES     = 16'h0500;
  localparam logic [15:0] REG_PERF_CTUS       = 16'h0508;
  localparam logic [15:0] REG_PERF_BINS       = 16'h0510;
  localparam logic [15:0] REG_PERF_CABAC_BUSY = 16'h0518;

  localparam logic [31:0] ID_VALUE = 32'h4E56_0100;
  localparam logic [31:0] CTU_LIMIT_RESET = 32'h0003_0D40;
  localparam logic [31:0] JOB_LIMIT_RESET = 32'h0400_0000;

  // STATUS fields
  localparam int unsigned ST_QUEUED_LSB  = 0;
  localparam int unsigned ST_COMP_LSB    = 8;
  localparam int unsigned ST_ERR_LSB     = 16;
  localparam int unsigned ST_QUEUE_FULL  = 24;
  localparam int unsigned ST_REFUSED     = 25;
  localparam int unsigned ST_BUSY        = 26;

  // IRQ bits
  localparam int unsigned IRQ_COMPLETION    = 0;
  localparam int unsigned IRQ_ERROR         = 1;
  localparam int unsigned IRQ_ERROR_DROPPED = 2;
  localparam int unsigned IRQ_COMMIT_REFUSED= 3;
  localparam int unsigned IRQ_WATCHDOG      = 4;
  localparam int unsigned IRQ_FATAL         = 5;
  localparam logic [31:0] IRQ_ALL = 32'h0000_003F;

  localparam int unsigned RESP_OKAY   = 0;
  localparam int unsigned RESP_SLVERR = 2;
  localparam int unsigned RESP_DECERR = 3;

  localparam int unsigned COMP_FIFO_DEPTH = 16;
  localparam int unsigned ERR_FIFO_DEPTH  = 64;
  localparam int unsigned JOB_QUEUE_DEPTH = 16;
  localparam int unsigned CTX_AREA_BYTES  = 192 * 1024;

  // completion status
  localparam int unsigned DONE_DECODED    = 0;
  localparam int unsigned DONE_NO_PICTURE = 1;
  localparam int unsigned DONE_SKIPPED    = 2;
  localparam int unsigned DONE_ABORTED    = 3;

  // error classes
  localparam int unsigned ERR_SYNTAX_RANGE  = 0;
  localparam int unsigned ERR_CABAC_OFFSET  = 1;
  localparam int unsigned ERR_END_OF_SLICE  = 2;
  localparam int unsigned ERR_RBSP_LEFTOVER = 3;
  localparam int unsigned ERR_CTU_BITS      = 4;
  localparam int unsigned ERR_TRUNCATED     = 5;
  localparam int unsigned ERR_REF_MISSING   = 6;
  localparam int unsigned ERR_PARAM_SET     = 7;
  localparam int unsigned ERR_SLICE_ORDER   = 8;
  localparam int unsigned ERR_UNSUPPORTED   = 9;
  localparam int unsigned ERR_WATCHDOG      = 10;
  localparam int unsigned ERR_BUS           = 11;

  // source units of error records
  localparam int unsigned SRC_AXI       = 0;
  localparam int unsigned SRC_BSDMA     = 1;
  localparam int unsigned SRC_JOB_LIMIT = 12;

  // address plan of the testbench memory
  localparam longint unsigned CTX_REGION     = 64'h10_0000_0000;
  localparam longint unsigned DESC_REGION    = 64'h20_0000_0000;
  localparam longint unsigned BITS_REGION    = 64'h30_0000_0000;
  localparam longint unsigned PIC_REGION     = 64'h40_0000_0000;

  typedef struct {
    int unsigned     clip;
    int unsigned     unit;
    int unsigned     tag;
    int unsigned     stream;
    longint unsigned desc;
    longint unsigned luma;
    longint unsigned chroma;
    longint unsigned mf;
    longint unsigned ref_copy;
    int unsigned     ref_luma_size;
    int unsigned     ref_chroma_size;
    int unsigned     pitch;
    int unsigned     max_width;
    int unsigned     max_height;
    int unsigned     flags;
    int unsigned     expect_status;
    bit              expect_clean;
    bit              injected;
    bit              model_damaged;
    longint unsigned commit_cycle;
    longint unsigned done_cycle;
  } host_job_t;

  typedef struct {
    int unsigned slot;
    int          poc;
    bit          referenced;
    bit          needed;
    int unsigned latency;
    int unsigned job;
  } dpb_entry_t;

  // a decoded picture and an error of the reference model's dumps
  typedef struct {
    int          poc;
    bit          damaged;
    int unsigned concealed;
    bit          output_flag;
    int unsigned width;
    int unsigned height;
    int unsigned depth;
    bit          not_stored;
  } model_pic_t;

  typedef struct {
    int unsigned err_class;
    int unsigned slice_addr;
    int unsigned ctu_addr;
    int unsigned nal_offset;
    int unsigned bit_offset;
    int          poc;
  } model_err_t;

  // completion record as read from COMP_W0..W7
  typedef struct {
    logic [31:0] word [8];
    int unsigned status;
    bit          damaged;
    int unsigned stream;
    int unsigned tag;
    int          poc;
    int unsigned slot;
    bit          output_flag;
    bit          irap;
    bit          no_output_prior;
    bit          not_stored;
    int unsigned max_reorder;
    int unsigned max_dec_minus1;
    int unsigned release_mask;
    int unsigned max_latency;
    int unsigned conf_left;
    int unsigned conf_right;
    int unsigned conf_top;
    int unsigned conf_bottom;
    int unsigned errors;
    int unsigned concealed;
    int unsigned cycles;
  } comp_rec_t;

  // error record as read from ERR_W0..W5
  typedef struct {
    logic [31:0] word [6];
    int unsigned err_class;
    int unsigned stream;
    int unsigned detail;
    int unsigned source;
    int unsigned tag;
    int          poc;
    int unsigned slice_addr;
    int unsigned ctu_addr;
    int unsigned nal_offset;
    int unsigned bit_offset;
  } err_rec_t;

  function automatic comp_rec_t decode_comp(input logic [31:0] word [8]);
    comp_rec_t rec;
    rec.word            = word;
    rec.status          = int'(word[0][2:1]);
    rec.damaged         = word[0][3];
    rec.stream          = int'(word[0][7:4]);
    rec.tag             = int'(word[0][31:16]);
    rec.poc             = int'(signed'(word[1]));
    rec.slot            = int'(word[2][3:0]);
    rec.output_flag     = word[2][4];
    rec.irap            = word[2][5];
    rec.no_output_prior = word[2][6];
    rec.not_stored      = word[2][7];
    rec.max_reorder     = int'(word[2][11:8]);
    rec.max_dec_minus1  = int'(word[2][15:12]);
    rec.release_mask    = int'(word[2][31:16]);
    rec.max_latency     = int'(word[3]);
    rec.conf_left       = int'(word[4][15:0]);
    rec.conf_right      = int'(word[4][31:16]);
    rec.conf_top        = int'(word[5][15:0]);
    rec.conf_bottom     = int'(word[5][31:16]);
    rec.errors          = int'(word[6][15:0]);
    rec.concealed       = int'(word[6][31:16]);
    rec.cycles          = int'(word[7]);
    return rec;
  endfunction

  function automatic err_rec_t decode_err(input logic [31:0] word [6]);
    err_rec_t rec;
    rec.word       = word;
    rec.err_class  = int'(word[0][4:1]);
    rec.stream     = int'(word[0][11:8]);
    rec.detail     = int'(word[0][23:16]);
    rec.source     = int'(word[0][31:24]);
    rec.tag        = int'(word[1][15:0]);
    rec.poc        = int'(signed'(word[2]));
    rec.slice_addr = int'(word[3][15:0]);
    rec.ctu_addr   = int'(word[3][31:16]);
    rec.nal_offset = int'(word[4]);
    rec.bit_offset = int'(word[5]);
    return rec;
  endfunction

  function automatic string class_name(input int unsigned value);
    case (value)
      ERR_SYNTAX_RANGE:  return "SYNTAX_RANGE";
      ERR_CABAC_OFFSET:  return "CABAC_OFFSET";
      ERR_END_OF_SLICE:  return "END_OF_SLICE";
      ERR_RBSP_LEFTOVER: return "RBSP_LEFTOVER";
      ERR_CTU_BITS:      return "CTU_BITS";
      ERR_TRUNCATED:     return "TRUNCATED";
      ERR_REF_MISSING:   return "REF_MISSING";
      ERR_PARAM_SET:     return "PARAM_SET";
      ERR_SLICE_ORDER:   return "SLICE_ORDER";
      ERR_UNSUPPORTED:   return "UNSUPPORTED";
      ERR_WATCHDOG:      return "WATCHDOG";
      ERR_BUS:           return "BUS";
      default:           return $sformatf("class%0d", value);
    endcase
  endfunction

  // rows of the reference copy's band that holds a row of a plane: the rows of its area (5 luma or 3 chroma rows
  // above the CTB row, the first clipped at 0, the last reaching the plane's bottom) that lie in the row's tile row
  function automatic void copy_band(input bit chroma, input int unsigned row, input int unsigned ctb_size,
                                    input int unsigned plane_rows, input int unsigned ctb_rows,
                                    output int unsigned first, output int unsigned last);
    int unsigned step = chroma ? ctb_size / 2 : ctb_size;
    int unsigned shift = chroma ? 3 : 5;
    int unsigned area = (row + shift) / step;
    int unsigned tile_top = row / 8 * 8;
    if (area > ctb_rows - 1) area = ctb_rows - 1;
    first = area * step > shift ? area * step - shift : 0;
    last = area == ctb_rows - 1 ? plane_rows - 1 : (area + 1) * step - shift - 1;
    if (first < tile_top) first = tile_top;
    if (last > tile_top + 7) last = tile_top + 7;
  endfunction

  function automatic longint unsigned round_up(input longint unsigned value, input longint unsigned unit);
    return ((value + unit - 1) / unit) * unit;
  endfunction

endpackage
