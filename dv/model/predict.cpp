#include <cstdio>
#include <map>
#include <memory>

#include "nv_model.h"

namespace nv {

// the interpolation and weighting of the decoder on pictures and PUs given in a text file:
//   pic ID W H BDL BDC, then W*H luma, W/2*H/2 Cb and W/2*H/2 Cr samples in hex
//   grey ID W H BDL BDC, a picture of mid-grey samples as the decoder makes for a missing reference
//   pu X Y W H PRED0 PRED1 REF0 REF1 MV0X MV0Y MV1X MV1Y WEIGHTED LDENOM CDENOM, then per list the luma
//      weight and offset, Cb weight and offset, Cr weight and offset, in decimal
// each PU is written as an ipred record of the --dump formats, predicted at the bit depths of its first reference
int run_predict(const char *in_path, const char *out_path) {
  FILE *in = fopen(in_path, "r");
  if (!in) {
    perror(in_path);
    return 2;
  }
  FILE *out = fopen(out_path, "w");
  if (!out) {
    perror(out_path);
    fclose(in);
    return 2;
  }
  std::map<int, std::unique_ptr<Picture>> pics;
  char kind[16];
  int pus = 0;
  while (fscanf(in, "%15s", kind) == 1) {
    std::string k = kind;
    if (k == "pic" || k == "grey") {
      int id, w, h, bdl, bdc;
      if (fscanf(in, "%d %d %d %d %d", &id, &w, &h, &bdl, &bdc) != 5) break;
      auto p = std::make_unique<Picture>();
      p->alloc(w, h, bdl, bdc);
      if (k == "pic") {
        for (int c = 0; c < 3; c++)
          for (int y = 0; y < p->ch(c); y++)
            for (int x = 0; x < p->cw(c); x++) {
              unsigned v;
              if (fscanf(in, "%x", &v) != 1) {
                fprintf(stderr, "%s: picture %d is short\n", in_path, id);
                return 2;
              }
              p->at(c, x, y) = (uint16_t)v;
            }
      }
      pics[id] = std::move(p);
    } else if (k == "pu") {
      InterPrediction ip;
      PredWeight weight[2];
      int v[15];
      for (int &x : v)
        if (fscanf(in, "%d", &x) != 1) {
          fprintf(stderr, "%s: short pu record\n", in_path);
          return 2;
        }
      for (int l = 0; l < 2; l++)
        if (fscanf(in, "%d %d %d %d %d %d", &weight[l].luma_weight, &weight[l].luma_offset, &weight[l].chroma_weight[0],
                   &weight[l].chroma_offset[0], &weight[l].chroma_weight[1], &weight[l].chroma_offset[1]) != 6) {
          fprintf(stderr, "%s: short pu record\n", in_path);
          return 2;
        }
      ip.x = v[0];
      ip.y = v[1];
      ip.w = v[2];
      ip.h = v[3];
      const Picture *first = nullptr;
      for (int l = 0; l < 2; l++) {
        ip.pred[l] = v[4 + l] != 0;
        ip.mv[l][0] = v[8 + 2 * l];
        ip.mv[l][1] = v[9 + 2 * l];
        ip.weight[l] = &weight[l];
        if (!ip.pred[l]) continue;
        auto it = pics.find(v[6 + l]);
        if (it == pics.end()) {
          fprintf(stderr, "%s: pu %d uses picture %d, which was not given\n", in_path, pus, v[6 + l]);
          return 2;
        }
        ip.ref[l] = it->second.get();
        if (!first) first = ip.ref[l];
      }
      if (!first) {
        fprintf(stderr, "%s: pu %d predicts from no list\n", in_path, pus);
        return 2;
      }
      ip.weighted = v[12] != 0;
      ip.luma_denom = v[13];
      ip.chroma_denom = v[14];
      Picture pred;
      pred.alloc(first->width, first->height, first->bit_depth_luma, first->bit_depth_chroma);
      predict_inter_samples(ip, pred);
      dump_ipred(out, pred, ip.x, ip.y, ip.w, ip.h);
      pus++;
    } else {
      fprintf(stderr, "%s: unknown record %s\n", in_path, kind);
      return 2;
    }
  }
  fclose(in);
  fclose(out);
  return 0;
}

}  // namespace nv
