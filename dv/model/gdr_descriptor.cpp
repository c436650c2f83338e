#include "gdr_descriptor.h"

namespace gdr {

namespace {

uint32_t get_word(const uint8_t* raw, int word) {
  const uint8_t* p = raw + 4 * word;
  return static_cast<uint32_t>(p[0]) | (static_cast<uint32_t>(p[1]) << 8) |
         (static_cast<uint32_t>(p[2]) << 16) |
         (static_cast<uint32_t>(p[3]) << 24);
}

void put_word(uint8_t* raw, int word, uint32_t value) {
  uint8_t* p = raw + 4 * word;
  for (int i = 0; i < 4; i++) {
    p[i] = static_cast<uint8_t>(value >> (8 * i));
  }
}

uint32_t field(uint32_t word, int lsb, int width) {
  return (word >> lsb) & ((1u << width) - 1);
}

}  // namespace

Descriptor unpack_descriptor(const uint8_t* raw) {
  Descriptor d;
  const uint32_t w1 = get_word(raw, 1);
  const uint32_t w6 = get_word(raw, 6);
  d.tag = get_word(raw, 0);
  d.zc = static_cast<int>(field(w1, 0, 9));
  d.bg = static_cast<int>(field(w1, 12, 1)) + 1;
  d.rv = static_cast<int>(field(w1, 16, 2));
  d.qm = static_cast<int>(field(w1, 24, 4));
  d.e = static_cast<int>(field(get_word(raw, 2), 0, 17));
  d.ncb = static_cast<int>(field(get_word(raw, 3), 0, 15));
  d.filler = static_cast<int>(field(get_word(raw, 4), 0, 14));
  d.tbs = static_cast<int>(field(get_word(raw, 5), 0, 21));
  d.cb_count = static_cast<int>(field(w6, 0, 8));
  d.cb_index = static_cast<int>(field(w6, 8, 8));
  d.harq_proc = static_cast<int>(field(w6, 16, 4));
  d.ndi = field(w6, 20, 1) != 0;
  d.harq_en = field(w6, 21, 1) != 0;
  d.et_en = field(w6, 22, 1) != 0;
  d.iter_limit = static_cast<int>(field(w6, 24, 5));
  d.generation = static_cast<int>(field(get_word(raw, 7), 0, 8));
  d.llr_addr =
      get_word(raw, 8) | (static_cast<uint64_t>(get_word(raw, 9)) << 32);
  d.out_addr =
      get_word(raw, 10) | (static_cast<uint64_t>(get_word(raw, 11)) << 32);
  return d;
}

std::array<uint8_t, kDescBytes> pack_descriptor(const Descriptor& d) {
  std::array<uint8_t, kDescBytes> raw{};
  put_word(raw.data(), 0, d.tag);
  put_word(raw.data(), 1,
           (static_cast<uint32_t>(d.zc) & 0x1ff) |
               (static_cast<uint32_t>(d.bg == 2) << 12) |
               ((static_cast<uint32_t>(d.rv) & 3) << 16) |
               ((static_cast<uint32_t>(d.qm) & 0xf) << 24));
  put_word(raw.data(), 2, static_cast<uint32_t>(d.e) & 0x1ffff);
  put_word(raw.data(), 3, static_cast<uint32_t>(d.ncb) & 0x7fff);
  put_word(raw.data(), 4, static_cast<uint32_t>(d.filler) & 0x3fff);
  put_word(raw.data(), 5, static_cast<uint32_t>(d.tbs) & 0x1fffff);
  put_word(raw.data(), 6,
           (static_cast<uint32_t>(d.cb_count) & 0xff) |
               ((static_cast<uint32_t>(d.cb_index) & 0xff) << 8) |
               ((static_cast<uint32_t>(d.harq_proc) & 0xf) << 16) |
               (static_cast<uint32_t>(d.ndi) << 20) |
               (static_cast<uint32_t>(d.harq_en) << 21) |
               (static_cast<uint32_t>(d.et_en) << 22) |
               ((static_cast<uint32_t>(d.iter_limit) & 0x1f) << 24));
  put_word(raw.data(), 7, static_cast<uint32_t>(d.generation) & 0xff);
  put_word(raw.data(), 8, static_cast<uint32_t>(d.llr_addr));
  put_word(raw.data(), 9, static_cast<uint32_t>(d.llr_addr >> 32));
  put_word(raw.data(), 10, static_cast<uint32_t>(d.out_addr));
  put_word(raw.data(), 11, static_cast<uint32_t>(d.out_addr >> 32));
  return raw;
}

Completion unpack_completion(const uint8_t* raw) {
  Completion c;
  const uint32_t w1 = get_word(raw, 1);
  c.tag = get_word(raw, 0);
  c.status = static_cast<int>(field(w1, 0, 5));
  c.cb_crc_ok = field(w1, 8, 1) != 0;
  c.tb_crc_ok = field(w1, 9, 1) != 0;
  c.tb_last = field(w1, 10, 1) != 0;
  c.harq_stored = field(w1, 11, 1) != 0;
  c.converged = field(w1, 12, 1) != 0;
  c.iterations = static_cast<int>(field(w1, 16, 5));
  c.queue = static_cast<int>(field(w1, 24, 4));
  c.ring_index = static_cast<int>(field(get_word(raw, 2), 0, 16));
  c.cycles = field(get_word(raw, 3), 0, 20);
  return c;
}

std::array<uint8_t, kCplBytes> pack_completion(const Completion& c) {
  std::array<uint8_t, kCplBytes> raw{};
  put_word(raw.data(), 0, c.tag);
  put_word(raw.data(), 1,
           (static_cast<uint32_t>(c.status) & 0x1f) |
               (static_cast<uint32_t>(c.cb_crc_ok) << 8) |
               (static_cast<uint32_t>(c.tb_crc_ok) << 9) |
               (static_cast<uint32_t>(c.tb_last) << 10) |
               (static_cast<uint32_t>(c.harq_stored) << 11) |
               (static_cast<uint32_t>(c.converged) << 12) |
               ((static_cast<uint32_t>(c.iterations) & 0x1f) << 16) |
               ((static_cast<uint32_t>(c.queue) & 0xf) << 24));
  put_word(raw.data(), 2, static_cast<uint32_t>(c.ring_index) & 0xffff);
  put_word(raw.data(), 3, c.cycles & 0xfffff);
  return raw;
}

}  // namespace gdr
