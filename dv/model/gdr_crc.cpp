#include "gdr_crc.h"

#include <array>

namespace gdr {

namespace {

struct CrcTable {
  std::array<uint32_t, 256> entry;
};

CrcTable make_table(CrcType type) {
  const int width = crc_length(type);
  const uint32_t mask = (width == 32) ? 0xffffffffu : ((1u << width) - 1);
  const uint32_t top = 1u << (width - 1);
  CrcTable table;
  for (uint32_t byte = 0; byte < 256; byte++) {
    uint32_t reg = byte << (width - 8);
    for (int bit = 0; bit < 8; bit++) {
      reg = (reg & top) ? ((reg << 1) ^ crc_poly(type)) : (reg << 1);
      reg &= mask;
    }
    table.entry[byte] = reg;
  }
  return table;
}

const CrcTable& table_for(CrcType type) {
  static const CrcTable crc24a = make_table(CrcType::kCrc24a);
  static const CrcTable crc24b = make_table(CrcType::kCrc24b);
  static const CrcTable crc16 = make_table(CrcType::kCrc16);
  switch (type) {
    case CrcType::kCrc24a:
      return crc24a;
    case CrcType::kCrc24b:
      return crc24b;
    default:
      return crc16;
  }
}

}  // namespace

int crc_length(CrcType type) {
  return type == CrcType::kCrc16 ? 16 : 24;
}

uint32_t crc_poly(CrcType type) {
  switch (type) {
    case CrcType::kCrc24a:
      return 0x864cfb;
    case CrcType::kCrc24b:
      return 0x800063;
    default:
      return 0x1021;
  }
}

uint32_t crc_bits(const std::vector<uint8_t>& bits, CrcType type,
                  size_t begin, size_t count) {
  const int width = crc_length(type);
  const uint32_t mask = (1u << width) - 1;
  const uint32_t top = 1u << (width - 1);
  const CrcTable& table = table_for(type);
  uint32_t reg = 0;
  size_t i = 0;

  // whole bytes
  for (; i + 8 <= count; i += 8) {
    uint32_t byte = 0;
    for (int bit = 0; bit < 8; bit++) {
      byte = (byte << 1) | (bits[begin + i + bit] & 1u);
    }
    const uint32_t index = ((reg >> (width - 8)) ^ byte) & 0xff;
    reg = ((reg << 8) ^ table.entry[index]) & mask;
  }

  // tail bits
  for (; i < count; i++) {
    const uint32_t in = bits[begin + i] & 1u;
    const uint32_t feedback = ((reg & top) ? 1u : 0u) ^ in;
    reg = (reg << 1) & mask;
    if (feedback) {
      reg ^= crc_poly(type);
    }
  }
  return reg;
}

uint32_t crc_bits(const std::vector<uint8_t>& bits, CrcType type) {
  return crc_bits(bits, type, 0, bits.size());
}

void append_crc(std::vector<uint8_t>& bits, CrcType type) {
  const uint32_t crc = crc_bits(bits, type);
  for (int bit = crc_length(type) - 1; bit >= 0; bit--) {
    bits.push_back(static_cast<uint8_t>((crc >> bit) & 1u));
  }
}

CrcType tb_crc_type(int a) {
  return a > 3824 ? CrcType::kCrc24a : CrcType::kCrc16;
}

}  // namespace gdr
