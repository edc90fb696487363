/* jice_drv.c: small bare-metal driver of the Jerez-ICE look-aside rings (see jice_drv.h).
 * Records are written and parsed byte by byte in little-endian order, so the driver does
 * not depend on the CPU's byte order. */
#include "jice_drv.h"

/* ---------------------------------------------------------------------------------------
 * Register access and byte helpers
 * ------------------------------------------------------------------------------------- */
/* The only two places that reach the registers: the platform's hooks with JICE_REG_HOOKS,
   volatile MMIO otherwise. */
static uint32_t reg_rd(const struct jice_dev *dev, uint32_t off)
{
#ifdef JICE_REG_HOOKS
  return jice_platform_reg_rd(dev->base, off);
#else
  return dev->base[off / 4u];
#endif
}

static void reg_wr(const struct jice_dev *dev, uint32_t off, uint32_t val)
{
#ifdef JICE_REG_HOOKS
  jice_platform_reg_wr(dev->base, off, val);
#else
  dev->base[off / 4u] = val;
#endif
}

static void put_le(uint8_t *p, uint64_t v, unsigned bytes)
{
  unsigned i;
  for (i = 0; i < bytes; i++) {
    p[i] = (uint8_t)(v >> (8u * i));
  }
}

static uint64_t get_le(const volatile uint8_t *p, unsigned bytes)
{
  uint64_t v = 0;
  unsigned i;
  for (i = 0; i < bytes; i++) {
    v |= (uint64_t)p[i] << (8u * i);
  }
  return v;
}

static uint16_t ring_mask(unsigned log2)
{
  return (uint16_t)((1u << log2) - 1u);
}

/* ---------------------------------------------------------------------------------------
 * Setup
 * ------------------------------------------------------------------------------------- */
int jice_init(struct jice_dev *dev, volatile void *base)
{
  uint32_t cfg0;
  uint32_t cfg1;
  unsigned q;

  if (dev == NULL) {
    return JICE_EINVAL;
  }
#ifndef JICE_REG_HOOKS
  if (base == NULL) {
    return JICE_EINVAL;
  }
#endif
  dev->base = (volatile uint32_t *)base;
  if (reg_rd(dev, JICE_REG_ID) != JICE_ID_VALUE ||
      (reg_rd(dev, JICE_REG_VERSION) >> JICE_VERSION_MAJOR_LSB) != JICE_VERSION_MAJOR) {
    return JICE_EDEV;
  }
  cfg0 = reg_rd(dev, JICE_REG_CFG0);
  cfg1 = reg_rd(dev, JICE_REG_CFG1);
  dev->num_queues = (cfg0 >> JICE_CFG0_QUEUES_LSB) & 0xFu;
  dev->num_ctx = (cfg1 >> JICE_CFG1_CTX_LSB) & 0xFFFFu;
  if (dev->num_queues == 0u || dev->num_queues > JICE_MAX_QUEUES) {
    return JICE_EDEV;
  }
  for (q = 0; q < JICE_MAX_QUEUES; q++) {
    dev->q[q].dr = NULL;
    dev->q[q].cr = NULL;
  }
  reg_wr(dev, JICE_REG_CTRL, 0u);
  reg_wr(dev, JICE_REG_IRQ_ENABLE, 0u);
  reg_wr(dev, JICE_REG_IRQ_STATUS, 0xFFFFFFFFu);
  return JICE_OK;
}

/* Clears Q_CTRL (ENABLE with it) and waits for Q_STATUS.IDLE, one Q_STATUS read per poll, at
   most JICE_IDLE_POLLS reads. Q_STATUS.FLUSHING reads the flush-pending bit that
   Q_CTRL.FLUSH reads: a flush running gives JICE_EBUSY at once. A disabled queue starts no
   fetch and takes no job, so IDLE stays 1 once read, until ENABLE is set again. */
static int queue_disable_wait_idle(struct jice_dev *dev, unsigned q)
{
  unsigned long n;
  uint32_t st;

  reg_wr(dev, JICE_Q_REG(q, JICE_Q_CTRL), 0u);
  for (n = 0; n < (unsigned long)JICE_IDLE_POLLS; n++) {
    st = reg_rd(dev, JICE_Q_REG(q, JICE_Q_STATUS));
    if ((st & (1u << JICE_QSTAT_FLUSHING_BIT)) != 0u) {
      return JICE_EBUSY;
    }
    if ((st & (1u << JICE_QSTAT_IDLE_BIT)) != 0u) {
      return JICE_OK;
    }
  }
  return JICE_EBUSY;
}

int jice_ring_setup(struct jice_dev *dev, unsigned q, void *dr, uint64_t dr_phys,
                    unsigned dr_log2, void *cr, uint64_t cr_phys, unsigned cr_log2,
                    unsigned weight)
{
  struct jice_ring *r;
  size_t i;
  size_t cr_bytes;

  if (dev == NULL || q >= dev->num_queues || dr == NULL || cr == NULL ||
      dr_log2 < 1u || dr_log2 > 15u || cr_log2 < 1u || cr_log2 > 15u ||
      (dr_phys & (JICE_DESC_BYTES - 1u)) != 0u || (cr_phys & (JICE_CPL_BYTES - 1u)) != 0u ||
      weight < 1u || weight > 15u) {
    return JICE_EINVAL;
  }
  /* The engine rejects ring base and size writes (PSLVERR, no effect) unless the queue is
   * disabled, idle and not flushing: disable it and wait for its jobs to end. */
  if (queue_disable_wait_idle(dev, q) != JICE_OK) {
    return JICE_EBUSY;
  }
  r = &dev->q[q];
  r->dr = (volatile uint8_t *)dr;
  r->cr = (volatile uint8_t *)cr;
  r->dr_log2 = dr_log2;
  r->cr_log2 = cr_log2;
  r->phase = 1;
  /* Each write of a ring's base or size starts that ring anew: DR_CONS and CR_PROD are
   * then their entries in the new ring, where fetching and completions resume. */
  reg_wr(dev, JICE_Q_REG(q, JICE_Q_DR_BASE_LO), (uint32_t)dr_phys);
  reg_wr(dev, JICE_Q_REG(q, JICE_Q_DR_BASE_HI), (uint32_t)(dr_phys >> 32));
  reg_wr(dev, JICE_Q_REG(q, JICE_Q_DR_SIZE), dr_log2);
  reg_wr(dev, JICE_Q_REG(q, JICE_Q_CR_BASE_LO), (uint32_t)cr_phys);
  reg_wr(dev, JICE_Q_REG(q, JICE_Q_CR_BASE_HI), (uint32_t)(cr_phys >> 32));
  reg_wr(dev, JICE_Q_REG(q, JICE_Q_CR_SIZE), cr_log2);
  r->prod = (uint16_t)(reg_rd(dev, JICE_Q_REG(q, JICE_Q_DR_CONS)) & ring_mask(dr_log2));
  r->cons = (uint16_t)(reg_rd(dev, JICE_Q_REG(q, JICE_Q_CR_PROD)) & ring_mask(cr_log2));
  /* The engine writes PHASE = 1 on the first lap, which starts at entry r->cons: a zeroed
   * entry reads as empty. The entries before it are first written on the second lap, with
   * PHASE = 0, so they start with PHASE = 1. */
  cr_bytes = (size_t)JICE_CPL_BYTES << cr_log2;
  for (i = 0; i < cr_bytes; i++) {
    r->cr[i] = 0;
  }
  for (i = 0; i < r->cons; i++) {
    r->cr[i * JICE_CPL_BYTES + 11u] = 0x80u;
  }
  JICE_WMB();
  reg_wr(dev, JICE_Q_REG(q, JICE_Q_DR_PROD), r->prod);
  reg_wr(dev, JICE_Q_REG(q, JICE_Q_CR_CONS), r->cons);
  reg_wr(dev, JICE_Q_REG(q, JICE_Q_CTRL),
         (1u << JICE_QCTRL_ENABLE_BIT) | (weight << JICE_QCTRL_WEIGHT_LSB));
  return JICE_OK;
}

void jice_enable(struct jice_dev *dev, int lookaside, int inline_port)
{
  uint32_t v = 0;
  if (lookaside) {
    v |= 1u << JICE_CTRL_ENABLE_BIT;
  }
  if (inline_port) {
    v |= 1u << JICE_CTRL_INLINE_EN_BIT;
  }
  reg_wr(dev, JICE_REG_CTRL, v);
}

/* ---------------------------------------------------------------------------------------
 * Descriptors and completions
 * ------------------------------------------------------------------------------------- */
/* Copies a serialized descriptor into the next ring slot of queue q and moves the producer
   index; JICE_EFULL when the ring is full. */
static int ring_push(struct jice_dev *dev, unsigned q, const uint8_t *d)
{
  struct jice_ring *r;
  uint16_t mask;
  uint16_t next;
  uint16_t cons;
  volatile uint8_t *slot;
  unsigned i;

  r = &dev->q[q];
  mask = ring_mask(r->dr_log2);
  next = (uint16_t)((r->prod + 1u) & mask);
  cons = (uint16_t)(reg_rd(dev, JICE_Q_REG(q, JICE_Q_DR_CONS)) & mask);
  if (next == cons) {
    return JICE_EFULL;  /* a ring holds at most 2^size - 1 descriptors */
  }
  slot = r->dr + (size_t)r->prod * JICE_DESC_BYTES;
  for (i = 0; i < JICE_DESC_BYTES; i++) {
    slot[i] = d[i];
  }
  r->prod = next;
  /* The descriptor must be in memory before the engine sees the new producer index. */
  JICE_WMB();
  reg_wr(dev, JICE_Q_REG(q, JICE_Q_DR_PROD), r->prod);
  return JICE_OK;
}

/* CTRL[15:13]: the descriptor's algorithm. */
#define CTRL_ALG_LSB 13u

int jice_desc_post(struct jice_dev *dev, unsigned q, const struct jice_job *job)
{
  uint8_t d[JICE_DESC_BYTES];
  uint32_t ctrl;
  uint32_t sgcnt;
  unsigned i;

  if (dev == NULL || job == NULL || q >= dev->num_queues || dev->q[q].dr == NULL) {
    return JICE_EINVAL;
  }
  for (i = 0; i < JICE_DESC_BYTES; i++) {
    d[i] = 0;
  }
  ctrl = ((uint32_t)(job->decrypt & 1u) << 0) | ((uint32_t)(job->iv_inline & 1u) << 1) |
         ((uint32_t)(job->aad_sg & 1u) << 2) | ((uint32_t)(job->src_sg & 1u) << 3) |
         ((uint32_t)(job->dst_sg & 1u) << 4) | ((uint32_t)(job->irq & 1u) << 5) |
         ((uint32_t)(job->tag_len & 0x1Fu) << 8) | ((uint32_t)(job->alg & 7u) << CTRL_ALG_LSB) |
         ((uint32_t)(job->iv_len & 0x7Fu) << 16) | ((uint32_t)job->ctx << 24);
  sgcnt = ((uint32_t)(job->aad_cnt & 0x3FFu)) | ((uint32_t)(job->src_cnt & 0x3FFu) << 10) |
          ((uint32_t)(job->dst_cnt & 0x3FFu) << 20);
  put_le(&d[0], ctrl, 4);
  put_le(&d[4], sgcnt, 4);
  put_le(&d[8], job->cookie, 8);
  put_le(&d[16], job->aad_len & 0xFFFFFFu, 4);
  put_le(&d[20], job->pld_len & 0xFFFFFFu, 4);
  if (job->iv_inline) {
    for (i = 0; i < 16u; i++) {
      d[24 + i] = job->iv[i];
    }
  } else {
    put_le(&d[24], job->iv_ptr, 8);
  }
  put_le(&d[40], job->aad_ptr, 8);
  put_le(&d[48], job->src_ptr, 8);
  put_le(&d[56], job->dst_ptr, 8);
  return ring_push(dev, q, d);
}

int jice_algs_get(struct jice_dev *dev, struct jice_algs *algs)
{
  uint32_t c;

  if (dev == NULL || algs == NULL) {
    return JICE_EINVAL;
  }
  c = reg_rd(dev, JICE_REG_CFG2);
  algs->cmac = (uint8_t)((c >> JICE_CFG2_CMAC_EN_BIT) & 1u);
  algs->xts = (uint8_t)((c >> JICE_CFG2_XTS_EN_BIT) & 1u);
  algs->kwrap = (uint8_t)((c >> JICE_CFG2_KWRAP_EN_BIT) & 1u);
  algs->chains = (uint8_t)((c >> JICE_CFG2_CHAINS_LSB) & ((1u << JICE_CFG2_CHAINS_W) - 1u));
  return JICE_OK;
}

/* Blob lengths of the specification's table ("Key import descriptor"): the plaintext is the
   key, then the salt (XPN), then Key2 (XTS); a blob is the plaintext padded to 8 bytes plus
   the 8-byte integrity semiblock. KW wraps only multiples of 8 bytes. */
uint32_t jice_import_blob_len(uint8_t padded, uint8_t key_size, uint8_t usage, uint8_t xpn)
{
  uint32_t key;
  uint32_t p;

  if (key_size > 2u || usage > JICE_USE_KEK || (xpn && usage != JICE_USE_GCM) ||
      (usage == JICE_USE_XTS && key_size == 1u)) {
    return 0;
  }
  key = 16u + 8u * key_size;
  p = key;
  if (xpn) {
    p += 12u;  /* the salt */
  }
  if (usage == JICE_USE_XTS) {
    p += key;  /* Key2 */
  }
  if (!padded && (p % 8u) != 0u) {
    return 0;
  }
  return ((p + 7u) / 8u) * 8u + 8u;
}

int jice_import_post(struct jice_dev *dev, unsigned q, const struct jice_import *imp)
{
  uint8_t d[JICE_DESC_BYTES];
  uint32_t ctrl;
  uint32_t len;
  unsigned i;

  if (dev == NULL || imp == NULL || q >= dev->num_queues || dev->q[q].dr == NULL ||
      imp->kek_ctx >= dev->num_ctx || imp->tgt_ctx >= dev->num_ctx ||
      imp->tgt_ctx == imp->kek_ctx) {
    return JICE_EINVAL;
  }
  len = jice_import_blob_len(imp->padded, imp->key_size, imp->usage, imp->xpn);
  if (len == 0u || len != imp->blob_len) {
    return JICE_EINVAL;
  }
  for (i = 0; i < JICE_DESC_BYTES; i++) {
    d[i] = 0;
  }
  /* DIR = 1 (unwrap), IRQ, ALG 3 or 4, CTX = the KEK; every other CTRL field zero. */
  ctrl = 1u | ((uint32_t)(imp->irq & 1u) << 5) |
         ((uint32_t)(imp->padded ? JICE_ALG_KWP_IMPORT : JICE_ALG_KW_IMPORT) << CTRL_ALG_LSB) |
         ((uint32_t)imp->kek_ctx << 24);
  put_le(&d[0], ctrl, 4);
  put_le(&d[8], imp->cookie, 8);
  put_le(&d[20], imp->blob_len, 4);
  /* IMP_ATTR, bytes 24..39. */
  d[24] = imp->tgt_ctx;
  d[25] = (uint8_t)((imp->key_size & 3u) | ((imp->usage & 3u) << 2) | ((imp->xpn & 1u) << 4));
  put_le(&d[26], imp->policy, 2);
  if (imp->xpn) {
    for (i = 0; i < 4u; i++) {
      d[28 + i] = imp->ssci[i];
    }
  }
  put_le(&d[48], imp->blob_ptr, 8);
  return ring_push(dev, q, d);
}

/* CTRL[7:6]: the XTS data-unit size; CTRL[22:16]: the IV length, 16 for XTS (the tweak). */
#define CTRL_DU_LSB     6u
#define CTRL_IVLEN_LSB  16u
#define XTS_TWEAK_BYTES 16u
#define XTS_MIN_BYTES   16u
#define PLDLEN_MAX      0xFFFFFFu
#define SG_CNT_MAX      0x3FFu

int jice_xts_post(struct jice_dev *dev, unsigned q, const struct jice_xts_job *job)
{
  uint8_t d[JICE_DESC_BYTES];
  struct jice_algs algs;
  uint32_t ctrl;
  uint32_t sgcnt;
  uint32_t last;
  unsigned i;

  if (dev == NULL || job == NULL || q >= dev->num_queues || dev->q[q].dr == NULL ||
      job->ctx >= dev->num_ctx || job->du_size > JICE_DU_4K || job->len < XTS_MIN_BYTES ||
      job->len > PLDLEN_MAX || job->src_sg_cnt > SG_CNT_MAX || job->dst_sg_cnt > SG_CNT_MAX ||
      (job->src_sg && job->src_sg_cnt == 0u) || (job->dst_sg && job->dst_sg_cnt == 0u)) {
    return JICE_EINVAL;
  }
  /* Every data unit has at least 16 bytes: only the last one may be shorter than the unit. */
  last = job->len;
  if (job->du_size == JICE_DU_512) {
    last = job->len & 0x1FFu;
  } else if (job->du_size == JICE_DU_4K) {
    last = job->len & 0xFFFu;
  }
  if (last != 0u && last < XTS_MIN_BYTES) {
    return JICE_EINVAL;
  }
  if (jice_algs_get(dev, &algs) != JICE_OK || !algs.xts) {
    return JICE_EINVAL;
  }
  for (i = 0; i < JICE_DESC_BYTES; i++) {
    d[i] = 0;
  }
  /* DIR, IV_INLINE = 1, SRC_SG, DST_SG, IRQ, DU_SIZE, ALG 2, IV_LEN 16, CTX; AAD_SG and
     TAG_LEN zero. */
  ctrl = ((uint32_t)(job->decrypt & 1u) << 0) | (1u << 1) |
         ((uint32_t)(job->src_sg & 1u) << 3) | ((uint32_t)(job->dst_sg & 1u) << 4) |
         ((uint32_t)(job->irq & 1u) << 5) | ((uint32_t)(job->du_size & 3u) << CTRL_DU_LSB) |
         ((uint32_t)JICE_ALG_XTS << CTRL_ALG_LSB) | (XTS_TWEAK_BYTES << CTRL_IVLEN_LSB) |
         ((uint32_t)job->ctx << 24);
  sgcnt = ((uint32_t)job->src_sg_cnt << 10) | ((uint32_t)job->dst_sg_cnt << 20);
  put_le(&d[0], ctrl, 4);
  put_le(&d[4], sgcnt, 4);
  put_le(&d[8], job->cookie, 8);
  put_le(&d[20], job->len, 4);
  /* TWEAK, bytes 24..39: the standard's little-endian byte array, its byte 0 first. */
  for (i = 0; i < XTS_TWEAK_BYTES; i++) {
    d[24 + i] = job->tweak[i];
  }
  put_le(&d[48], job->src, 8);
  put_le(&d[56], job->dst, 8);
  return ring_push(dev, q, d);
}

void jice_xts_tweak_add(uint8_t out[16], const uint8_t tweak[16], uint32_t u)
{
  uint64_t carry = u;
  unsigned i;

  for (i = 0; i < XTS_TWEAK_BYTES; i++) {
    carry += tweak[i];
    out[i] = (uint8_t)carry;
    carry >>= 8;
  }
}

int jice_cpl_poll(struct jice_dev *dev, unsigned q, struct jice_cpl *cpl)
{
  struct jice_ring *r;
  volatile uint8_t *e;
  uint16_t mask;

  if (dev == NULL || cpl == NULL || q >= dev->num_queues || dev->q[q].cr == NULL) {
    return JICE_EINVAL;
  }
  r = &dev->q[q];
  e = r->cr + (size_t)r->cons * JICE_CPL_BYTES;
  if (((e[11] >> 7) & 1u) != r->phase) {
    return 0;
  }
  /* The phase bit is read first; the rest of the record only after it. */
  JICE_RMB();
  cpl->cookie = get_le(&e[0], 8);
  cpl->status = e[8];
  cpl->err_phase = (uint8_t)(e[9] & 0xFu);
  cpl->queue = (uint8_t)(e[9] >> 4);
  cpl->ctx = e[10];
  cpl->bytes = (uint32_t)get_le(&e[12], 4);
  mask = ring_mask(r->cr_log2);
  r->cons = (uint16_t)((r->cons + 1u) & mask);
  if (r->cons == 0u) {
    r->phase ^= 1u;  /* the engine flips PHASE on each wrap */
  }
  reg_wr(dev, JICE_Q_REG(q, JICE_Q_CR_CONS), r->cons);
  return 1;
}

/* ---------------------------------------------------------------------------------------
 * Interrupts, queue control, PN events
 * ------------------------------------------------------------------------------------- */
void jice_irq_enable(struct jice_dev *dev, uint32_t mask)
{
  reg_wr(dev, JICE_REG_IRQ_ENABLE, mask);
}

uint32_t jice_irq_ack(struct jice_dev *dev)
{
  uint32_t st = reg_rd(dev, JICE_REG_IRQ_STATUS);
  /* RW1C; the PN bit stays set while PN events wait in the FIFO. */
  reg_wr(dev, JICE_REG_IRQ_STATUS, st);
  return st;
}

void jice_coalesce(struct jice_dev *dev, unsigned q, uint8_t count, uint32_t timer)
{
  if (q < dev->num_queues) {
    reg_wr(dev, JICE_Q_REG(q, JICE_Q_COAL_CNT), count);
    reg_wr(dev, JICE_Q_REG(q, JICE_Q_COAL_TIMER), timer & 0xFFFFFFu);
  }
}

int jice_queue_stop_flush(struct jice_dev *dev, unsigned q)
{
  uint32_t v;
  if (dev == NULL || q >= dev->num_queues) {
    return JICE_EINVAL;
  }
  v = reg_rd(dev, JICE_Q_REG(q, JICE_Q_CTRL)) & ~(1u << JICE_QCTRL_FLUSH_BIT);
  v |= 1u << JICE_QCTRL_STOP_BIT;
  reg_wr(dev, JICE_Q_REG(q, JICE_Q_CTRL), v);  /* STOP first: FLUSH needs it set */
  reg_wr(dev, JICE_Q_REG(q, JICE_Q_CTRL), v | (1u << JICE_QCTRL_FLUSH_BIT));
  return jice_queue_flush_done(dev, q);
}

int jice_queue_flush_done(struct jice_dev *dev, unsigned q)
{
  if (dev == NULL || q >= dev->num_queues) {
    return JICE_EINVAL;
  }
  if (reg_rd(dev, JICE_Q_REG(q, JICE_Q_CTRL)) & (1u << JICE_QCTRL_FLUSH_BIT)) {
    return JICE_EBUSY;
  }
  /* The flush set DR_CONS to DR_PROD: software's view of the ring restarts there. */
  dev->q[q].prod =
      (uint16_t)(reg_rd(dev, JICE_Q_REG(q, JICE_Q_DR_CONS)) & ring_mask(dev->q[q].dr_log2));
  return JICE_OK;
}

int jice_pn_event_pop(struct jice_dev *dev, uint8_t *ctx)
{
  uint32_t v = reg_rd(dev, JICE_REG_PN_EVT);
  if (((v >> JICE_PN_EVT_VALID_BIT) & 1u) == 0u) {
    return 0;
  }
  if (ctx != NULL) {
    *ctx = (uint8_t)(v >> JICE_PN_EVT_CTX_LSB);
  }
  return 1;
}

/* ---------------------------------------------------------------------------------------
 * Context attribute window (never key or H bits)
 * ------------------------------------------------------------------------------------- */
int jice_ctx_attr_read(struct jice_dev *dev, unsigned ctx, struct jice_ctx_attr *attr,
                       struct jice_ctx_info *info)
{
  uint32_t st;
  if (dev == NULL || ctx >= dev->num_ctx) {
    return JICE_EINVAL;
  }
  reg_wr(dev, JICE_REG_CTX_SEL, ctx);
  reg_wr(dev, JICE_REG_CTX_CMD, 1u << JICE_CTXCMD_READ_BIT);  /* completes with the data */
  if (attr != NULL) {
    attr->sci = (uint64_t)reg_rd(dev, JICE_REG_CTX_SCI_LO) |
                ((uint64_t)reg_rd(dev, JICE_REG_CTX_SCI_HI) << 32);
    attr->tx_pn = (uint64_t)reg_rd(dev, JICE_REG_CTX_TX_PN) |
                  ((uint64_t)reg_rd(dev, JICE_REG_CTX_TX_PN_HI) << 32);
    attr->pn_thr = (uint64_t)reg_rd(dev, JICE_REG_CTX_PN_THR) |
                   ((uint64_t)reg_rd(dev, JICE_REG_CTX_PN_THR_HI) << 32);
    attr->rx_pn = (uint64_t)reg_rd(dev, JICE_REG_CTX_RX_PN) |
                  ((uint64_t)reg_rd(dev, JICE_REG_CTX_RX_PN_HI) << 32);
    attr->window = reg_rd(dev, JICE_REG_CTX_WINDOW);
    attr->replay_en = (uint8_t)(reg_rd(dev, JICE_REG_CTX_REPLAY) & 1u);
  }
  if (info != NULL) {
    st = reg_rd(dev, JICE_REG_CTX_STATUS);
    info->valid = (uint8_t)((st >> JICE_CTXST_VALID_BIT) & 1u);
    info->pending = (uint8_t)((st >> JICE_CTXST_PENDING_BIT) & 1u);
    info->key_size = (uint8_t)((st >> JICE_CTXST_KEYSIZE_LSB) & 3u);
    info->xpn = (uint8_t)((st >> JICE_CTXST_XPN_BIT) & 1u);
    info->usage = (uint8_t)((st >> JICE_CTXST_USAGE_LSB) & 3u);
    info->policy = (uint16_t)(st >> JICE_CTXST_POLICY_LSB);
  }
  return JICE_OK;
}

int jice_ctx_attr_write(struct jice_dev *dev, unsigned ctx, const struct jice_ctx_attr *attr,
                        unsigned wmask)
{
  if (dev == NULL || attr == NULL || ctx >= dev->num_ctx || (wmask & ~0x3Fu) != 0u) {
    return JICE_EINVAL;
  }
  reg_wr(dev, JICE_REG_CTX_SEL, ctx);
  reg_wr(dev, JICE_REG_CTX_WMASK, wmask);
  reg_wr(dev, JICE_REG_CTX_SCI_LO, (uint32_t)attr->sci);
  reg_wr(dev, JICE_REG_CTX_SCI_HI, (uint32_t)(attr->sci >> 32));
  /* Each PN bit of the mask stores the whole 64-bit field: both halves are written. */
  reg_wr(dev, JICE_REG_CTX_TX_PN, (uint32_t)attr->tx_pn);
  reg_wr(dev, JICE_REG_CTX_TX_PN_HI, (uint32_t)(attr->tx_pn >> 32));
  reg_wr(dev, JICE_REG_CTX_PN_THR, (uint32_t)attr->pn_thr);
  reg_wr(dev, JICE_REG_CTX_PN_THR_HI, (uint32_t)(attr->pn_thr >> 32));
  reg_wr(dev, JICE_REG_CTX_RX_PN, (uint32_t)attr->rx_pn);
  reg_wr(dev, JICE_REG_CTX_RX_PN_HI, (uint32_t)(attr->rx_pn >> 32));
  reg_wr(dev, JICE_REG_CTX_WINDOW, attr->window);
  reg_wr(dev, JICE_REG_CTX_REPLAY, attr->replay_en & 1u);
  /* Read-modify-write of the selected fields in the context; completes when stored. */
  reg_wr(dev, JICE_REG_CTX_CMD, 1u << JICE_CTXCMD_WRITE_BIT);
  return JICE_OK;
}

int jice_ctx_rx_pn_raise(struct jice_dev *dev, unsigned ctx, uint64_t pn, uint64_t *next)
{
  if (dev == NULL || ctx >= dev->num_ctx) {
    return JICE_EINVAL;
  }
  reg_wr(dev, JICE_REG_CTX_SEL, ctx);
  reg_wr(dev, JICE_REG_CTX_RX_PN, (uint32_t)pn);
  reg_wr(dev, JICE_REG_CTX_RX_PN_HI, (uint32_t)(pn >> 32));
  /* RAISE alone: merged with the frames' next-PN updates in the inline unit; the write
   * completes once it has taken effect, and the RX PN registers then hold the result. */
  reg_wr(dev, JICE_REG_CTX_CMD, 1u << JICE_CTXCMD_RAISE_BIT);
  if (next != NULL) {
    *next = ((uint64_t)reg_rd(dev, JICE_REG_CTX_RX_PN_HI) << 32) |
            (uint64_t)reg_rd(dev, JICE_REG_CTX_RX_PN);
  }
  return JICE_OK;
}

int jice_key_busy(struct jice_dev *dev)
{
  return (int)((reg_rd(dev, JICE_REG_STATUS) >> JICE_STATUS_KEY_BUSY_BIT) & 1u);
}
