#include "gdr_segment.h"

#include "gdr_basegraph.h"
#include "gdr_crc.h"

namespace gdr {

Segmentation segment(int bg, int a) {
  Segmentation seg;
  seg.bg = bg;
  seg.a = a;
  if ((bg != 1 && bg != 2) || a <= 0) {
    return seg;
  }
  seg.tb_crc_len = crc_length(tb_crc_type(a));
  seg.b = a + seg.tb_crc_len;

  const int kcb = bg == 1 ? 8448 : 3840;
  int b_prime = seg.b;
  if (seg.b <= kcb) {
    seg.c = 1;
    seg.cb_crc_len = 0;
  } else {
    seg.cb_crc_len = 24;
    seg.c = (seg.b + (kcb - seg.cb_crc_len) - 1) / (kcb - seg.cb_crc_len);
    b_prime = seg.b + seg.c * seg.cb_crc_len;
  }
  if (b_prime % seg.c != 0) {
    return seg;
  }
  seg.kprime = b_prime / seg.c;

  if (bg == 1) {
    seg.kb = 22;
  } else if (seg.b > 640) {
    seg.kb = 10;
  } else if (seg.b > 560) {
    seg.kb = 9;
  } else if (seg.b > 192) {
    seg.kb = 8;
  } else {
    seg.kb = 6;
  }

  for (int zc : lifting_sizes()) {
    if (seg.kb * zc >= seg.kprime) {
      seg.zc = zc;
      break;
    }
  }
  if (seg.zc == 0) {
    return seg;
  }
  seg.k = (bg == 1 ? 22 : 10) * seg.zc;
  seg.f = seg.k - seg.kprime;
  seg.valid = true;
  return seg;
}

}  // namespace gdr
