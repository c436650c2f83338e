#include "gdr_stimulus.h"

#include <cmath>
#include <stdexcept>
#include <string>

namespace gdr_tb {

namespace {

constexpr double kCleanSnrDb = 100.0;
constexpr int8_t kCleanLlr = 20;

}  // namespace

int TransportBlock::n() const {
  return (gdr::graph_cols(bg) - 2) * seg.zc;
}

TransportBlock make_transport_block(uint32_t id, int bg, int a, Rng& rng) {
  TransportBlock tb;
  tb.id = id;
  tb.bg = bg;
  tb.a = a;
  tb.seg = gdr::segment(bg, a);
  if (!tb.seg.valid) {
    throw std::invalid_argument("no segmentation for A " + std::to_string(a));
  }
  tb.payload.resize(static_cast<size_t>(a));
  for (uint8_t& bit : tb.payload) {
    bit = static_cast<uint8_t>(rng.next() & 1u);
  }

  std::vector<uint8_t> bits = tb.payload;
  gdr::append_crc(bits, gdr::tb_crc_type(a));
  const int c = tb.seg.c;
  const int cb_crc = c > 1 ? 24 : 0;
  const int data_bits = tb.seg.kprime - cb_crc;
  if (static_cast<int>(bits.size()) != c * data_bits) {
    throw std::logic_error("segmentation does not cover the transport block");
  }
  for (int r = 0; r < c; r++) {
    std::vector<uint8_t> info(bits.begin() + r * data_bits,
                              bits.begin() + (r + 1) * data_bits);
    if (c > 1) {
      gdr::append_crc(info, gdr::CrcType::kCrc24b);
    }
    info.resize(static_cast<size_t>(tb.seg.k), 0);
    std::vector<uint8_t> codeword = gdr::ldpc_encode(bg, tb.seg.zc, info);
    if (!gdr::syndrome_ok(bg, tb.seg.zc, codeword, gdr::graph_rows(bg))) {
      throw std::logic_error("encoder output fails the parity checks");
    }
    tb.codewords.push_back(std::move(codeword));
  }
  return tb;
}

int e_for_rate(const TransportBlock& tb, double rate, int qm) {
  const int e = static_cast<int>(std::lround(tb.seg.kprime / rate));
  return std::max(qm, e - e % qm);
}

std::vector<uint8_t> rate_match(const TransportBlock& tb, int cb,
                                const Transmission& tx) {
  gdr::CbGeometry geom;
  geom.bg = tb.bg;
  geom.zc = tb.seg.zc;
  geom.ils = gdr::lifting_set_index(tb.seg.zc);
  geom.ncb = tx.ncb > 0 ? tx.ncb : tb.n();
  geom.filler = tb.seg.f;
  const std::vector<int> walk =
      gdr::selection_walk(geom, gdr::k0(tb.bg, tx.rv, geom.ncb, geom.zc), tx.e);
  const std::vector<uint8_t>& codeword = tb.codewords.at(static_cast<size_t>(cb));
  const int symbols = tx.e / tx.qm;
  std::vector<uint8_t> out(static_cast<size_t>(tx.e));
  for (int m = 0; m < symbols; m++) {
    for (int i = 0; i < tx.qm; i++) {
      const int position = walk[static_cast<size_t>(i * symbols + m)];
      out[static_cast<size_t>(i + m * tx.qm)] =
          codeword[static_cast<size_t>(position + 2 * geom.zc)];
    }
  }
  return out;
}

std::vector<int8_t> channel_llrs(const std::vector<uint8_t>& bits, int qm,
                                 double snr_db, uint64_t seed) {
  std::vector<int8_t> llrs(bits.size());
  if (snr_db >= kCleanSnrDb) {
    for (size_t i = 0; i < bits.size(); i++) {
      llrs[i] = bits[i] ? static_cast<int8_t>(-kCleanLlr) : kCleanLlr;
    }
    return llrs;
  }
  const std::vector<double> soft = gdr::awgn_llrs(bits, qm, snr_db, seed);
  for (size_t i = 0; i < bits.size(); i++) {
    llrs[i] = gdr::quantize_llr(soft[i]);
  }
  return llrs;
}

CodeBlockJob make_cb_job(const TransportBlock& tb, int cb,
                         const Transmission& tx, uint64_t seed) {
  CodeBlockJob job;
  gdr::Descriptor& desc = job.desc;
  desc.zc = tb.seg.zc;
  desc.bg = tb.bg;
  desc.rv = tx.rv;
  desc.qm = tx.qm;
  desc.e = tx.e;
  desc.ncb = tx.ncb > 0 ? tx.ncb : tb.n();
  desc.filler = tb.seg.f;
  desc.tbs = tb.a;
  desc.cb_count = tb.seg.c;
  desc.cb_index = cb;
  desc.et_en = true;
  desc.iter_limit = 8;
  Transmission used = tx;
  used.ncb = desc.ncb;
  job.llrs = channel_llrs(rate_match(tb, cb, used), tx.qm, tx.snr_db, seed);
  return job;
}

int tbs_for_zc(int bg, int zc, int cb_count) {
  for (int a = 8; a <= 1000000; a += 8) {
    const gdr::Segmentation seg = gdr::segment(bg, a);
    if (seg.valid && seg.zc == zc && seg.c == cb_count) {
      return a;
    }
    if (seg.valid && seg.c > cb_count) {
      break;
    }
  }
  return 0;
}

}  // namespace gdr_tb
