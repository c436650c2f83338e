#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace gdr {

enum class CrcType { kCrc24a, kCrc24b, kCrc16 };

int crc_length(CrcType type);
uint32_t crc_poly(CrcType type);

// CRC of TS 38.212 section 5.1 over bits[begin, begin + count), one bit per
// byte, first bit the highest-order coefficient. Appending the result MSB
// first gives a word whose crc_bits is zero.
uint32_t crc_bits(const std::vector<uint8_t>& bits, CrcType type,
                  size_t begin, size_t count);
uint32_t crc_bits(const std::vector<uint8_t>& bits, CrcType type);

void append_crc(std::vector<uint8_t>& bits, CrcType type);

// Transport-block CRC type for payload size a
CrcType tb_crc_type(int a);

}  // namespace gdr
