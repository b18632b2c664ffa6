#include <cstdarg>
#include <map>

#include "nv_model.h"

namespace nv {

void fail(ErrClass c, const char *fmt, ...) {
  char buf[256];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(buf, sizeof buf, fmt, ap);
  va_end(ap);
  throw DecodeError(c, buf);
}

static std::map<std::string, long> g_counts;

void count(const std::string &what) { g_counts[what]++; }

void print_counts(FILE *f) {
  for (const auto &kv : g_counts) fprintf(f, "%-24s %ld\n", kv.first.c_str(), kv.second);
}

// Annex B byte stream to NAL units; trailing zero bytes are dropped, and a final 03 that
// follows a cabac_zero_word is dropped with them
std::vector<NalUnit> split_nal_units(const std::vector<uint8_t> &s) {
  std::vector<NalUnit> out;
  size_t n = s.size();
  size_t i = 0;

  auto find_start = [&](size_t from) -> size_t {
    for (size_t k = from; k + 2 < n; k++)
      if (s[k] == 0 && s[k + 1] == 0 && s[k + 2] == 1) return k;
    return n;
  };

  size_t sc = find_start(0);
  while (sc < n) {
    size_t begin = sc + 3;
    size_t next = find_start(begin);
    size_t end = next;
    while (end > begin && s[end - 1] == 0) end--;

    NalUnit nal;
    nal.offset = begin;
    int zeros = 0;
    for (i = begin; i < end; i++) {
      uint8_t b = s[i];
      if (zeros >= 2 && b == 3) {
        zeros = 0;
        if (i + 1 == end) break;
        nal.epb_rbsp_pos.push_back(nal.rbsp.size());
        continue;
      }
      zeros = (b == 0) ? zeros + 1 : 0;
      nal.rbsp.push_back(b);
    }
    if (nal.rbsp.size() >= 2) {
      nal.type = (nal.rbsp[0] >> 1) & 0x3f;
      nal.layer_id = ((nal.rbsp[0] & 1) << 5) | (nal.rbsp[1] >> 3);
      nal.temporal_id_plus1 = nal.rbsp[1] & 7;
      out.push_back(std::move(nal));
    }
    sc = next;
  }
  return out;
}

FILE *BitReader::syntax_trace = nullptr;

void BitReader::trace(size_t start, const char *name, long long value) const {
  if (!syntax_trace || !traced_ || depth_ || !*name) return;
  fprintf(syntax_trace, "%zu %02x %zu %s %lld\n", nal_->offset + escaped_byte(start), 0x80 >> (start & 7), start, name,
          value);
}

uint32_t BitReader::u(int n, const char *name) {
  elem_ = pos_;
  uint32_t v = 0;
  for (int k = 0; k < n; k++) {
    if (pos_ >= size_bits()) fail(ERR_TRUNCATED, "NAL unit ends inside %s", name);
    v = (v << 1) | ((nal_->rbsp[pos_ >> 3] >> (7 - (pos_ & 7))) & 1);
    pos_++;
  }
  trace(elem_, name, v);
  return v;
}

uint32_t BitReader::ue(const char *name, uint32_t max) {
  size_t start = pos_;
  depth_++;
  struct Leave {
    int &d;
    ~Leave() { d--; }
  } leave{depth_};
  int zeros = 0;
  uint64_t v = 0;
  // a unit that ends inside the code is recorded at the element's first bit, not at the bit it lacks
  try {
    while (u(1, name) == 0) {
      zeros++;
      if (zeros > 31) {
        elem_ = start;
        fail(ERR_SYNTAX_RANGE, "%s: Exp-Golomb prefix too long", name);
      }
    }
    v = ((1ull << zeros) - 1) + (zeros ? u(zeros, name) : 0);
  } catch (const DecodeError &) {
    elem_ = start;
    throw;
  }
  elem_ = start;
  depth_--;
  trace(start, name, (long long)v);
  depth_++;
  if (v > max) fail(ERR_SYNTAX_RANGE, "%s = %llu out of range", name, (unsigned long long)v);
  return (uint32_t)v;
}

int32_t BitReader::se(const char *name, int32_t lo, int32_t hi) {
  uint32_t k = ue(name);
    int64_t v = (k & 1) ? (int64_t)((k + 1) / 2) : -(int64_t)(k / 2);
  if (v < lo || v > hi) fail(ERR_SYNTAX_RANGE, "%s = %lld out of range", name, (long long)v);
  return (int32_t)v;
}

bool BitReader::more_rbsp_data() const {
  size_t total = size_bits();
  if (pos_ >= total) return false;
  // last set bit of the RBSP is the stop bit
  size_t last = total;
  while (last > 0) {
    size_t b = last - 1;
    if ((nal_->rbsp[b >> 3] >> (7 - (b & 7))) & 1) break;
    last--;
  }
  return pos_ + 1 < last;
}

size_t BitReader::escaped_byte(size_t bitpos) const {
  size_t byte = bitpos >> 3;
  size_t removed = 0;
  for (size_t p : nal_->epb_rbsp_pos)
    if (p <= byte) removed++;
  return byte + removed;
}

}  // namespace nv
