// test configuration
int width;
int height;
int log2_ctb;
int size;
int bd_luma;
int bd_chroma;
int cb_offset;
int cr_offset;
int width_ctbs;
int height_ctbs;
int stall_percent;
int errors;

// picture under test
int luma_in[MAX_H][MAX_W];
int chroma_in[2][MAX_H/2][MAX_W/2];
int luma_out[MAX_H][MAX_W];
int chroma_out[2][MAX_H/2][MAX_W/2];
int luma_hits[MAX_H][MAX_W];
int chroma_hits[MAX_H/2][MAX_W/2];

// what nv_dbf forwards of each CTB
typedef struct {
  int concealed;
  sao_param_t sao;
} ctb_t;
ctb_t ctbs[MAX_H/16][MAX_W/16];

// addr_rs of the CTUs in stream order
int ctu_order[$];

// input streams
lf_rec_t lf_queue[$];
edge_rec_t edge_queue[$];
recon_rec_t recon_queue[$];

task automatic push_param_beats(input logic [PIC_PARAM_BEATS*PARAM_W-1:0] bits, int beats, rec_kind_e kind);
  for (int index = 0; index < beats; index++) begin
    lf_rec_t rec;
    param_beat_t beat;
    beat = '0;
    beat.index = PARAM_IDX_W'(index);
    beat.word = bits[PARAM_W * index +: PARAM_W];
    rec = '0;
    rec.kind = kind;
    rec.payload = LF_PAYLOAD_W'(beat);
    lf_queue.push_back(rec);
  end
endtask

// stream drivers
task automatic drive_lf();
  while (lf_queue.size() > 0) begin
    lf_valid <= $urandom_range(99) >= stall_percent;
    lf <= lf_queue[0];
    @(posedge clk);
    if (lf_valid && lf_ready) void'(lf_queue.pop_front());
  end
  lf_valid <= 1'b0;
endtask

task automatic drive_edge();
  while (edge_queue.size() > 0) begin
    edge_valid <= $urandom_range(99) >= stall_percent;
    motion_edge <= edge_queue[0];
    @(posedge clk);
    if (edge_valid && edge_ready) void'(edge_queue.pop_front());
  end
  edge_valid <= 1'b0;
endtask

task automatic drive_recon();
  while (recon_queue.size() > 0) begin
    recon_valid <= $urandom_range(99) >= stall_percent;
    recon <= recon_queue[0];
    @(posedge clk);
    if (recon_valid && recon_ready) void'(recon_queue.pop_front());
  end
  recon_valid <= 1'b0;
endtask
