#ifndef GDR_REGS_H
#define GDR_REGS_H

#include <stdint.h>

#define GDR_NUM_QUEUES 16u
#define GDR_ID_VALUE 0x47445210u

/* global registers */
#define GDR_REG_ID 0x00000u
#define GDR_REG_CAPS 0x00004u
#define GDR_REG_CTRL 0x00008u
#define GDR_REG_STATUS 0x0000Cu
#define GDR_REG_QUANTUM 0x00010u
#define GDR_REG_FE_QUANTUM 0x00014u
#define GDR_REG_HARQ_BASE_LO 0x00018u
#define GDR_REG_HARQ_BASE_HI 0x0001Cu
#define GDR_REG_HARQ_PAGES 0x00020u
#define GDR_REG_IRQ_STATUS 0x00024u
#define GDR_REG_DROP_COUNT 0x00028u
#define GDR_REG_FREE_PAGES 0x0002Cu

#define GDR_CAPS_LANES(v) ((v) & 0x3FFu)
#define GDR_CAPS_INLINE(v) (((v) >> 16) & 1u)
#define GDR_CAPS_QUEUES(v) (((v) >> 24) & 0xFFu)
#define GDR_CTRL_FLUSH_ALL (1u << 0)
#define GDR_STATUS_FLUSHING(v, q) (((v) >> (q)) & 1u)
#define GDR_STATUS_FLUSH_DONE(v, q) (((v) >> (16 + (q))) & 1u)

/* per-queue registers */
#define GDR_REG_QUEUE(q) (0x00100u + 0x40u * (q))
#define GDR_REG_Q_CTRL(q) (GDR_REG_QUEUE(q) + 0x00u)
#define GDR_REG_Q_WEIGHT(q) (GDR_REG_QUEUE(q) + 0x04u)
#define GDR_REG_Q_HARQ_QUOTA(q) (GDR_REG_QUEUE(q) + 0x08u)
#define GDR_REG_Q_POOL_SHARE(q) (GDR_REG_QUEUE(q) + 0x0Cu)
#define GDR_REG_Q_SLOT_LIMIT(q) (GDR_REG_QUEUE(q) + 0x10u)
#define GDR_REG_Q_ITER_CAP(q) (GDR_REG_QUEUE(q) + 0x14u)
#define GDR_REG_Q_DESC_PI(q) (GDR_REG_QUEUE(q) + 0x18u)
#define GDR_REG_Q_DESC_CI(q) (GDR_REG_QUEUE(q) + 0x1Cu)
#define GDR_REG_Q_CPL_PI(q) (GDR_REG_QUEUE(q) + 0x20u)
#define GDR_REG_Q_CPL_CI(q) (GDR_REG_QUEUE(q) + 0x24u)
#define GDR_REG_Q_RING_CFG(q) (GDR_REG_QUEUE(q) + 0x28u)
#define GDR_REG_Q_DESC_BASE_LO(q) (GDR_REG_QUEUE(q) + 0x2Cu)
#define GDR_REG_Q_DESC_BASE_HI(q) (GDR_REG_QUEUE(q) + 0x30u)
#define GDR_REG_Q_CPL_BASE_LO(q) (GDR_REG_QUEUE(q) + 0x34u)
#define GDR_REG_Q_CPL_BASE_HI(q) (GDR_REG_QUEUE(q) + 0x38u)
#define GDR_REG_Q_IRQ_CFG(q) (GDR_REG_QUEUE(q) + 0x3Cu)

#define GDR_Q_CTRL_ENABLE (1u << 0)
#define GDR_Q_CTRL_FLUSH (1u << 1)
#define GDR_Q_CTRL_FLUSH_DONE (1u << 2)
#define GDR_Q_RING_CFG(desc_log2, cpl_log2) (((desc_log2) & 0x1Fu) | (((cpl_log2) & 0x1Fu) << 8))
#define GDR_Q_IRQ_CFG(count, timer) (((count) & 0xFFu) | (((timer) & 0xFFFFu) << 16))

/* per-queue statistics */
#define GDR_REG_STATS(q) (0x00500u + 0x20u * (q))
#define GDR_REG_S_COMPLETED(q) (GDR_REG_STATS(q) + 0x00u)
#define GDR_REG_S_ERRORS(q) (GDR_REG_STATS(q) + 0x04u)
#define GDR_REG_S_HARQ_NOT_STORED(q) (GDR_REG_STATS(q) + 0x08u)
#define GDR_REG_S_CYCLES(q) (GDR_REG_STATS(q) + 0x0Cu)

/* per-queue error status, write one to clear, and its interrupt enable */
#define GDR_REG_ERR(q) (0x00800u + 0x8u * (q))
#define GDR_REG_E_STATUS(q) (GDR_REG_ERR(q) + 0x0u)
#define GDR_REG_E_IRQ_EN(q) (GDR_REG_ERR(q) + 0x4u)
#define GDR_REG_ERR_SUMMARY 0x00880u

#define GDR_E_CPL_WR (1u << 0)
#define GDR_E_DESC_RD (1u << 1)
#define GDR_E_HARQ (1u << 2)
#define GDR_E_POOL_DROP (1u << 3)
#define GDR_E_ALL 0xFu
#define GDR_IRQ_STATUS_LINE(v, q) (((v) >> (q)) & 1u)
#define GDR_IRQ_STATUS_ERROR(v, q) (((v) >> (16 + (q))) & 1u)

/* on-chip rings of the inline build */
#define GDR_RING_SLOTS 32u
#define GDR_DESC_WINDOW(q, slot, word) (0x10000u + 0x800u * (q) + 0x40u * (slot) + 4u * (word))
#define GDR_CPL_WINDOW(q, slot, word) (0x20000u + 0x200u * (q) + 0x10u * (slot) + 4u * (word))

/* descriptor, 64 bytes */
typedef struct {
  uint32_t word[16];
} gdr_desc_t;

#define GDR_D_W1(zc, bg, rv, qm) \
  (((zc) & 0x1FFu) | (((bg) & 1u) << 12) | (((rv) & 3u) << 16) | (((qm) & 0xFu) << 24))
#define GDR_D_BG1 0u
#define GDR_D_BG2 1u
#define GDR_D_W6(count, index, proc, ndi, harq_en, et_en, iter_limit)                     \
  (((count) & 0xFFu) | (((index) & 0xFFu) << 8) | (((proc) & 0xFu) << 16) |             \
   (((ndi) & 1u) << 20) | (((harq_en) & 1u) << 21) | (((et_en) & 1u) << 22) |           \
   (((iter_limit) & 0x1Fu) << 24))

static inline void gdr_desc_fill(gdr_desc_t *d, uint32_t tag, uint32_t w1, uint32_t e,
                                 uint32_t ncb, uint32_t filler, uint32_t tbs, uint32_t w6,
                                 uint32_t generation, uint64_t llr_addr, uint64_t out_addr) {
  for (int i = 0; i < 16; i++) d->word[i] = 0;
  d->word[0] = tag;
  d->word[1] = w1;
  d->word[2] = e & 0x1FFFFu;
  d->word[3] = ncb & 0x7FFFu;
  d->word[4] = filler & 0x3FFFu;
  d->word[5] = tbs & 0x1FFFFFu;
  d->word[6] = w6;
  d->word[7] = generation & 0xFFu;
  d->word[8] = (uint32_t)llr_addr;
  d->word[9] = (uint32_t)(llr_addr >> 32);
  d->word[10] = (uint32_t)out_addr;
  d->word[11] = (uint32_t)(out_addr >> 32);
}

/* completion, 16 bytes */
typedef struct {
  uint32_t word[4];
} gdr_cpl_t;

#define GDR_C_TAG(c) ((c)->word[0])
#define GDR_C_STATUS(c) ((c)->word[1] & 0x1Fu)
#define GDR_C_CB_CRC_OK(c) (((c)->word[1] >> 8) & 1u)
#define GDR_C_TB_CRC_OK(c) (((c)->word[1] >> 9) & 1u)
#define GDR_C_TB_LAST(c) (((c)->word[1] >> 10) & 1u)
#define GDR_C_HARQ_STORED(c) (((c)->word[1] >> 11) & 1u)
#define GDR_C_CONVERGED(c) (((c)->word[1] >> 12) & 1u)
#define GDR_C_ITERATIONS(c) (((c)->word[1] >> 16) & 0x1Fu)
#define GDR_C_QUEUE(c) (((c)->word[1] >> 24) & 0xFu)
#define GDR_C_RING_INDEX(c) ((c)->word[2] & 0xFFFFu)
#define GDR_C_CYCLES(c) ((c)->word[3] & 0xFFFFFu)

/* completion status */
enum gdr_status {
  GDR_ST_OK = 0,
  GDR_ST_ERR_BG = 1,
  GDR_ST_ERR_ZC = 2,
  GDR_ST_ERR_QM = 3,
  GDR_ST_ERR_E = 4,
  GDR_ST_ERR_NCB = 5,
  GDR_ST_ERR_FILLER = 6,
  GDR_ST_ERR_CB_SEQ = 7,
  GDR_ST_ERR_ITER = 8,
  GDR_ST_ERR_HARQ_GEOM = 9,
  GDR_ST_ERR_LLR_COUNT = 10,
  GDR_ST_ERR_POOL = 11,
  GDR_ST_ERR_DESC_BUS = 12,
  GDR_ST_ERR_LLR_BUS = 13,
  GDR_ST_ERR_OUT_BUS = 14,
  GDR_ST_ERR_HARQ_BUS = 15,
  GDR_ST_FLUSHED = 16,
  GDR_ST_ERR_ADDR = 17
};

#endif
