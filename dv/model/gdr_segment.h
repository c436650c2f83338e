#pragma once

namespace gdr {

// Code-block segmentation of TS 38.212 section 5.2.2 for a transport block
// of a bits on graph bg, including the transport-block CRC.
struct Segmentation {
  int bg = 1;
  int a = 0;
  int b = 0;          // a plus the transport-block CRC
  int tb_crc_len = 0;
  int c = 0;
  int cb_crc_len = 0;
  int kprime = 0;
  int kb = 0;         // Kb of the segmentation rule (6, 8, 9 or 10 for BG2)
  int zc = 0;
  int k = 0;          // 22 Zc or 10 Zc
  int f = 0;
  bool valid = false;
};

Segmentation segment(int bg, int a);

}  // namespace gdr
