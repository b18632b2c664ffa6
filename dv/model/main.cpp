#include <cstring>
#include <fstream>
#include <iostream>
#include <iterator>

#include "nv_model.h"
#include "tables.h"

static void usage() {
  fprintf(stderr,
          "usage: nv_model [-o out.yuv] [--pics dir] [--dump dir] [--memory file] [--motion file] [--bins file]\n"
          "                [--slices file] [--pictures file] [--predict in.txt out.txt]\n"
          "                [--jobs file] [--ctu-map file] [--syntax file] [--largest width height]\n"
          "                [--pitch bytes]\n"
          "                [--ctu file] [--errors file] [--stats] [--no-loop-filter] stream.hevc\n");
}

int main(int argc, char **argv) {
  nv::init_tables();
  nv::Dumps dumps;
  const char *input = nullptr, *out = nullptr, *pics = nullptr, *jobs = nullptr;
  int largest_width = 0, largest_height = 0, pitch = 0;
  bool stats = false, no_loop_filter = false;
  auto open = [](const char *name) {
    FILE *f = fopen(name, "w");
    if (!f) {
      perror(name);
      exit(2);
    }
    return f;
  };
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    bool has_value = i + 1 < argc;
    if (a == "-o" && has_value)
      out = argv[++i];
    else if (a == "--pics" && has_value)
      pics = argv[++i];
    else if (a == "--bins" && has_value)
      dumps.bins = open(argv[++i]);
    else if (a == "--slices" && has_value)
      dumps.slices = open(argv[++i]);
    else if (a == "--dump" && has_value) {
      std::string dir = argv[++i];
      dumps.bins = open((dir + "/bins.txt").c_str());
      dumps.slices = open((dir + "/slices.txt").c_str());
      dumps.errors = open((dir + "/errors.txt").c_str());
      dumps.ctu = open((dir + "/ctu_bits.txt").c_str());
      dumps.cu = open((dir + "/cu.txt").c_str());
      dumps.tu = open((dir + "/tu.txt").c_str());
      dumps.pred = open((dir + "/pred.txt").c_str());
      dumps.lf = open((dir + "/lf.txt").c_str());
      dumps.mv = open((dir + "/mv.txt").c_str());
      dumps.ipred = open((dir + "/ipred.txt").c_str());
      dumps.mf = open((dir + "/mf.txt").c_str());
      dumps.resid = open((dir + "/resid.txt").c_str());
      dumps.pictures = open((dir + "/pictures.txt").c_str());
      dumps.edges = open((dir + "/edges.txt").c_str());
      dumps.nals = open((dir + "/nals.txt").c_str());
      dumps.stages = dir;
    } else if (a == "--ctu" && has_value)
      dumps.ctu = open(argv[++i]);
    else if (a == "--motion" && has_value)
      dumps.motion = fopen(argv[++i], "wb");
    else if (a == "--memory" && has_value)
      dumps.memory = fopen(argv[++i], "wb");
    else if (a == "--pictures" && has_value)
      dumps.pictures = open(argv[++i]);
    else if (a == "--ctu-map" && has_value)
      dumps.ctu_map = open(argv[++i]);
    else if (a == "--syntax" && has_value)
      nv::BitReader::syntax_trace = open(argv[++i]);
    else if (a == "--largest" && i + 2 < argc) {
      largest_width = atoi(argv[i + 1]);
      largest_height = atoi(argv[i + 2]);
      i += 2;
    } else if (a == "--pitch" && has_value)
      pitch = atoi(argv[++i]);
    else if (a == "--jobs" && has_value)
      jobs = argv[++i];
    else if (a == "--predict" && i + 2 < argc) {
      int rc = nv::run_predict(argv[i + 1], argv[i + 2]);
      return rc;
    } else if (a == "--no-loop-filter")
      no_loop_filter = true;
    else if (a == "--stats")
      stats = true;
    else if (a == "--errors" && has_value)
      dumps.errors = open(argv[++i]);
    else if (a[0] != '-' && !input)
      input = argv[i];
    else {
      usage();
      return 2;
    }
  }
  if (!input) {
    usage();
    return 2;
  }
  std::ifstream in(input, std::ios::binary);
  if (!in) {
    perror(input);
    return 2;
  }
  std::vector<uint8_t> stream((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());

  nv::Decoder dec(dumps);
  dec.largest_width = largest_width;
  dec.largest_height = largest_height;
  dec.pitch = pitch;
  if (out) {
    dec.out_yuv = fopen(out, "wb");
    if (!dec.out_yuv) {
      perror(out);
      return 2;
    }
  }
  if (pics) dec.per_pic_dir = pics;
  dec.skip_loop_filter = no_loop_filter;
  if (jobs) {
    std::ifstream job_file(jobs);
    if (!job_file) {
      perror(jobs);
      return 2;
    }
    size_t first, last;
    while (job_file >> first >> last) dec.job_starts.push_back(first);
  }
  dec.decode_stream(stream);
  if (dec.out_yuv) fclose(dec.out_yuv);
  for (FILE *f : {dumps.bins, dumps.slices, dumps.ctu, dumps.errors, dumps.cu, dumps.tu, dumps.pred, dumps.lf,
                  dumps.mv, dumps.ipred, dumps.mf, dumps.resid, dumps.pictures, dumps.memory, dumps.edges, dumps.nals,
                  dumps.motion, dumps.ctu_map})
    if (f) fclose(f);
  if (stats) nv::print_counts(stdout);
  fprintf(stderr, "%d pictures, %d errors\n", dec.pictures_decoded, dec.errors);
  return dec.errors ? 1 : 0;
}
