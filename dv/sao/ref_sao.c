/* Picture-level sample adaptive offset of the HEVC standard (8.7.3), written from the standard as the SAO
   unit's own check. */
#include <string.h>

#define MAX_W 2048
#define MAX_H 512
#define MAX_CTBS ((MAX_W / 16) * (MAX_H / 16))

static int width, height, log2_ctb, bd[2], across_tiles;
static int in[3][MAX_H][MAX_W], out[3][MAX_H][MAX_W];

static struct {
  int type[3], band[3], eo_class[3], offset[3][4];
  unsigned long long keep;
  int slice, addr_ts, across_slices, tile;
} ctb[MAX_CTBS];

static int ctbs_wide(void) { return (width + (1 << log2_ctb) - 1) >> log2_ctb; }

void sao_init(int w, int h, int log2, int bdl, int bdc, int tiles) {
  width = w; height = h; log2_ctb = log2; bd[0] = bdl; bd[1] = bdc; across_tiles = tiles;
  memset(ctb, 0, sizeof ctb);
}

void sao_set_sample(int c, int x, int y, int value) { in[c][y][x] = value; }
int sao_get_sample(int c, int x, int y) { return out[c][y][x]; }

void sao_set_ctb(int cx, int cy, int c, int type, int band, int eo_class, int o0, int o1, int o2, int o3) {
  int i = cy * ctbs_wide() + cx;
  ctb[i].type[c] = type; ctb[i].band[c] = band; ctb[i].eo_class[c] = eo_class;
  ctb[i].offset[c][0] = o0; ctb[i].offset[c][1] = o1; ctb[i].offset[c][2] = o2; ctb[i].offset[c][3] = o3;
}

void sao_set_ctb_info(int cx, int cy, int keep_low, int keep_high, int slice, int addr_ts, int across_slices,
                      int tile) {
  int i = cy * ctbs_wide() + cx;
  ctb[i].keep = (unsigned)keep_low | ((unsigned long long)(unsigned)keep_high << 32);
  ctb[i].slice = slice; ctb[i].addr_ts = addr_ts; ctb[i].across_slices = across_slices; ctb[i].tile = tile;
}

static const int hpos[4][2] = {{-1, 1}, {0, 0}, {-1, 1}, {1, -1}};
static const int vpos[4][2] = {{0, 0}, {-1, 1}, {-1, 1}, {-1, 1}};

void sao_run(void) {
  for (int c = 0; c < 3; c++) {
    int sub = c ? 1 : 0, w = width >> sub, h = height >> sub, depth = bd[c ? 1 : 0];
    for (int y = 0; y < h; y++)
      for (int x = 0; x < w; x++) {
        int lx = x << sub, ly = y << sub;
        int i = (ly >> log2_ctb) * ctbs_wide() + (lx >> log2_ctb);
        int value = in[c][y][x], offset = 0;
        int block = (((ly & ((1 << log2_ctb) - 1)) >> 3) << 3) | ((lx & ((1 << log2_ctb) - 1)) >> 3);
        out[c][y][x] = value;
        if (ctb[i].type[c] == 0 || ((ctb[i].keep >> block) & 1)) continue;
        if (ctb[i].type[c] == 1) {
          int k = ((value >> (depth - 5)) - ctb[i].band[c]) & 31;
          if (k < 4) offset = ctb[i].offset[c][k];
        } else {
          int edge = 2, usable = 1;
          for (int s = 0; s < 2; s++) {
            int nx = x + hpos[ctb[i].eo_class[c]][s], ny = y + vpos[ctb[i].eo_class[c]][s];
            if (nx < 0 || ny < 0 || nx >= w || ny >= h) { usable = 0; break; }
            int j = ((ny << sub) >> log2_ctb) * ctbs_wide() + ((nx << sub) >> log2_ctb);
            if (ctb[j].slice != ctb[i].slice &&
                ((ctb[j].addr_ts < ctb[i].addr_ts && !ctb[i].across_slices) ||
                 (ctb[i].addr_ts < ctb[j].addr_ts && !ctb[j].across_slices))) { usable = 0; break; }
            if (ctb[j].tile != ctb[i].tile && !across_tiles) { usable = 0; break; }
            int n = in[c][ny][nx];
            edge += value > n ? 1 : (value < n ? -1 : 0);
          }
          if (!usable) continue;
          /* edgeIdx 0, 1, 2 become 1, 2, 0 */
          if (edge == 0) offset = ctb[i].offset[c][0];
          else if (edge == 1) offset = ctb[i].offset[c][1];
          else if (edge == 3) offset = ctb[i].offset[c][2];
          else if (edge == 4) offset = ctb[i].offset[c][3];
        }
        value += offset;
        out[c][y][x] = value < 0 ? 0 : (value > (1 << depth) - 1 ? (1 << depth) - 1 : value);
      }
  }
}
