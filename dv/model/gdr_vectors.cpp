#include "gdr_vectors.h"

#include <cmath>
#include <cstring>
#include <fstream>
#include <iterator>
#include <stdexcept>

namespace gdr {

namespace {

const char kMagic[8] = {'G', 'D', 'R', 'V', 'E', 'C', '1', '\0'};
constexpr uint32_t kVersion = 1;
constexpr uint32_t kRecTb = 1;
constexpr uint32_t kRecJob = 2;
constexpr size_t kHeaderBytes = 32;
constexpr size_t kTbHeadBytes = 24;
constexpr size_t kJobHeadBytes = 24;

uint32_t get32(const std::vector<uint8_t>& data, size_t offset) {
  if (offset + 4 > data.size()) {
    throw std::runtime_error("vector file truncated");
  }
  return static_cast<uint32_t>(data[offset]) |
         (static_cast<uint32_t>(data[offset + 1]) << 8) |
         (static_cast<uint32_t>(data[offset + 2]) << 16) |
         (static_cast<uint32_t>(data[offset + 3]) << 24);
}

void put32(std::vector<uint8_t>& data, uint32_t value) {
  for (int i = 0; i < 4; i++) {
    data.push_back(static_cast<uint8_t>(value >> (8 * i)));
  }
}

void set32(std::vector<uint8_t>& data, size_t offset, uint32_t value) {
  for (int i = 0; i < 4; i++) {
    data[offset + i] = static_cast<uint8_t>(value >> (8 * i));
  }
}

void pad4(std::vector<uint8_t>& data) {
  while (data.size() % 4 != 0) {
    data.push_back(0);
  }
}

}  // namespace

const VecTransportBlock& VectorSet::tb(uint32_t id) const {
  for (const VecTransportBlock& block : tbs) {
    if (block.id == id) {
      return block;
    }
  }
  throw std::runtime_error("unknown transport block " + std::to_string(id));
}

VectorSet read_vectors(const std::string& path) {
  std::ifstream file(path, std::ios::binary);
  if (!file) {
    throw std::runtime_error("cannot open " + path);
  }
  std::vector<uint8_t> data((std::istreambuf_iterator<char>(file)),
                            std::istreambuf_iterator<char>());
  if (data.size() < kHeaderBytes ||
      std::memcmp(data.data(), kMagic, sizeof kMagic) != 0) {
    throw std::runtime_error(path + ": not a vector file");
  }
  if (get32(data, 8) != kVersion) {
    throw std::runtime_error(path + ": unsupported version");
  }
  const uint32_t records = get32(data, 12);
  const uint32_t jobs = get32(data, 16);
  const uint32_t tbs = get32(data, 20);
  VectorSet set;
  set.seed = get32(data, 24) | (static_cast<uint64_t>(get32(data, 28)) << 32);

  size_t offset = kHeaderBytes;
  for (uint32_t r = 0; r < records; r++) {
    const uint32_t type = get32(data, offset);
    const uint32_t length = get32(data, offset + 4);
    if (length < 8 || length % 4 != 0 || offset + length > data.size()) {
      throw std::runtime_error(path + ": bad record length");
    }
    if (type == kRecTb) {
      VecTransportBlock block;
      block.id = get32(data, offset + 8);
      block.a = static_cast<int>(get32(data, offset + 12));
      block.c = static_cast<int>(get32(data, offset + 16));
      block.bg = static_cast<int>(get32(data, offset + 20));
      const size_t bytes = (static_cast<size_t>(block.a) + 7) / 8;
      if (kTbHeadBytes + bytes > length) {
        throw std::runtime_error(path + ": short transport block record");
      }
      for (int i = 0; i < block.a; i++) {
        const uint8_t byte = data[offset + kTbHeadBytes + i / 8];
        block.payload.push_back((byte >> (7 - i % 8)) & 1);
      }
      set.tbs.push_back(block);
    } else if (type == kRecJob) {
      VecJob job;
      job.tb_id = get32(data, offset + 8);
      job.transmission = static_cast<int>(get32(data, offset + 12));
      job.es_n0_db = static_cast<int32_t>(get32(data, offset + 16)) / 1000.0;
      const size_t desc_offset = offset + kJobHeadBytes;
      if (kJobHeadBytes + kDescBytes > length) {
        throw std::runtime_error(path + ": short job record");
      }
      job.desc = unpack_descriptor(&data[desc_offset]);
      const size_t e = static_cast<size_t>(job.desc.e);
      if (kJobHeadBytes + kDescBytes + e > length) {
        throw std::runtime_error(path + ": job record shorter than E");
      }
      const uint8_t* llr = &data[desc_offset + kDescBytes];
      for (size_t i = 0; i < e; i++) {
        job.llrs.push_back(static_cast<int8_t>(llr[i]));
      }
      set.jobs.push_back(job);
    } else {
      throw std::runtime_error(path + ": unknown record type");
    }
    offset += length;
  }
  if (set.jobs.size() != jobs || set.tbs.size() != tbs) {
    throw std::runtime_error(path + ": record counts disagree with header");
  }
  for (const VecJob& job : set.jobs) {
    set.tb(job.tb_id);
  }
  return set;
}

void write_vectors(const std::string& path, const VectorSet& set) {
  std::vector<uint8_t> body;
  uint32_t records = 0;
  size_t next_job = 0;

  // every transport block record precedes the jobs that use it
  for (const VecTransportBlock& block : set.tbs) {
    const size_t start = body.size();
    put32(body, kRecTb);
    put32(body, 0);
    put32(body, block.id);
    put32(body, static_cast<uint32_t>(block.a));
    put32(body, static_cast<uint32_t>(block.c));
    put32(body, static_cast<uint32_t>(block.bg));
    for (int i = 0; i < block.a; i += 8) {
      uint8_t byte = 0;
      for (int b = 0; b < 8; b++) {
        const int bit = i + b < block.a ? block.payload[i + b] : 0;
        byte = static_cast<uint8_t>(byte | (bit << (7 - b)));
      }
      body.push_back(byte);
    }
    pad4(body);
    set32(body, start + 4, static_cast<uint32_t>(body.size() - start));
    records++;

    while (next_job < set.jobs.size() && set.jobs[next_job].tb_id == block.id) {
      const VecJob& job = set.jobs[next_job++];
      const size_t job_start = body.size();
      put32(body, kRecJob);
      put32(body, 0);
      put32(body, job.tb_id);
      put32(body, static_cast<uint32_t>(job.transmission));
      put32(body, static_cast<uint32_t>(
                      static_cast<int32_t>(std::lround(job.es_n0_db * 1000))));
      put32(body, 0);
      const auto raw = pack_descriptor(job.desc);
      body.insert(body.end(), raw.begin(), raw.end());
      for (int8_t llr : job.llrs) {
        body.push_back(static_cast<uint8_t>(llr));
      }
      pad4(body);
      set32(body, job_start + 4,
            static_cast<uint32_t>(body.size() - job_start));
      records++;
    }
  }
  if (next_job != set.jobs.size()) {
    throw std::runtime_error("jobs must follow their transport block in order");
  }

  std::vector<uint8_t> header(kMagic, kMagic + sizeof kMagic);
  put32(header, kVersion);
  put32(header, records);
  put32(header, static_cast<uint32_t>(set.jobs.size()));
  put32(header, static_cast<uint32_t>(set.tbs.size()));
  put32(header, static_cast<uint32_t>(set.seed));
  put32(header, static_cast<uint32_t>(set.seed >> 32));

  std::ofstream file(path, std::ios::binary);
  file.write(reinterpret_cast<const char*>(header.data()), header.size());
  file.write(reinterpret_cast<const char*>(body.data()), body.size());
  if (!file) {
    throw std::runtime_error("cannot write " + path);
  }
}

}  // namespace gdr
