/* Abacus-HCE bare-metal driver. See hce_drv.h for the interface and the programming model
 * in the specification (Programming model, Software) for the rules it follows. */
#include "hce_drv.h"

#include <stdatomic.h>
#include <stddef.h>
#include <string.h>

#define HCE_ADDR_LIMIT (1ull << 48)

static uint32_t rd(const hce_dev_t *dev, uint32_t off) {
  return dev->mmio.read32(dev->mmio.ctx, off);
}

static void wr(const hce_dev_t *dev, uint32_t off, uint32_t val) {
  dev->mmio.write32(dev->mmio.ctx, off, val);
}

/* Orders ring-memory accesses against MMIO: descriptors before the doorbell, a record's
 * phase byte before its other bytes, and the record reads before the CQ head write that lets
 * the engine overwrite the entry. */
static void fence(const hce_dev_t *dev) {
  if (dev->mmio.fence != NULL) {
    dev->mmio.fence(dev->mmio.ctx);
  } else {
    atomic_thread_fence(memory_order_seq_cst);
  }
}

static uint32_t qrd(const hce_queue_t *q, uint32_t off) { return rd(q->dev, HCE_QREG(q->id, off)); }

static void qwr(const hce_queue_t *q, uint32_t off, uint32_t val) {
  wr(q->dev, HCE_QREG(q->id, off), val);
}

int hce_init(hce_dev_t *dev, const hce_mmio_t *mmio) {
  if ((dev == NULL) || (mmio == NULL) || (mmio->read32 == NULL) || (mmio->write32 == NULL)) {
    return HCE_E_INVAL;
  }
  memset(dev, 0, sizeof(*dev));
  dev->mmio = *mmio;
  if ((rd(dev, HCE_REG_ID) != HCE_ID_VALUE) ||
      (HCE_VERSION_MAJOR(rd(dev, HCE_REG_VERSION)) != HCE_VERSION_MAJOR(HCE_VERSION_VALUE))) {
    return HCE_E_NODEV;
  }
  uint32_t cfg0 = rd(dev, HCE_REG_CFG0);
  dev->num_cores = (uint8_t)HCE_CFG_FIELD(cfg0, 0);
  dev->num_queues = (uint8_t)HCE_CFG_FIELD(cfg0, 1);
  dev->num_contexts = (uint8_t)HCE_CFG_FIELD(cfg0, 2);
  dev->num_keys = (uint8_t)HCE_CFG_FIELD(cfg0, 3);
  return HCE_OK;
}

void hce_enable(hce_dev_t *dev, bool on) { wr(dev, HCE_REG_CTRL, on ? HCE_CTRL_ENABLE : 0u); }

bool hce_idle(hce_dev_t *dev) { return (rd(dev, HCE_REG_STATUS) & HCE_STATUS_IDLE) != 0u; }

/* A disabled queue is held in reset by the engine (SQ head and CQ tail 0, CQ phase 1) and
 * takes the SQ tail and CQ head written meanwhile, so the registers are written with the
 * queue disabled and the queue is enabled last. A queue with jobs in flight is aborted and
 * its records consumed before it is set up again. */
int hce_queue_setup(hce_dev_t *dev, hce_queue_t *q, unsigned id, const hce_queue_cfg_t *cfg) {
  if ((dev == NULL) || (q == NULL) || (cfg == NULL) || (cfg->sq == NULL) || (cfg->cq == NULL) ||
      (id >= dev->num_queues) || (cfg->sq_log2 < HCE_RING_LOG2_MIN) ||
      (cfg->sq_log2 > HCE_RING_LOG2_MAX) || (cfg->cq_log2 < HCE_RING_LOG2_MIN) ||
      (cfg->cq_log2 > HCE_RING_LOG2_MAX) || ((cfg->sq_bus & 63u) != 0u) ||
      ((cfg->cq_bus & 15u) != 0u) || (cfg->sq_bus >= HCE_ADDR_LIMIT) ||
      (cfg->cq_bus >= HCE_ADDR_LIMIT)) {
    return HCE_E_INVAL;
  }
  q->dev = dev;
  q->id = id;
  q->sq = cfg->sq;
  q->cq = cfg->cq;
  q->sq_mask = (1u << cfg->sq_log2) - 1u;
  q->cq_mask = (1u << cfg->cq_log2) - 1u;
  q->sq_tail = 0u;
  q->sq_head = 0u;
  q->cq_head = 0u;
  q->phase = HCE_CPL_PHASE;

  qwr(q, HCE_QREG_CTRL, 0u);
  qwr(q, HCE_QREG_SQ_BASE_LO, (uint32_t)cfg->sq_bus);
  qwr(q, HCE_QREG_SQ_BASE_HI, (uint32_t)(cfg->sq_bus >> 32));
  qwr(q, HCE_QREG_CQ_BASE_LO, (uint32_t)cfg->cq_bus);
  qwr(q, HCE_QREG_CQ_BASE_HI, (uint32_t)(cfg->cq_bus >> 32));
  qwr(q, HCE_QREG_SIZE, HCE_QSIZE(cfg->sq_log2, cfg->cq_log2));
  qwr(q, HCE_QREG_CQ_HEAD, 0u);
  qwr(q, HCE_QREG_SQ_TAIL, 0u);
  /* Phase 0 everywhere: no stale entry looks like a first-pass record. */
  memset(cfg->cq, 0, sizeof(hce_cpl_t) << cfg->cq_log2);
  fence(dev);
  qwr(q, HCE_QREG_CTRL,
      HCE_QCTRL_ENABLE | (cfg->halt_on_error ? HCE_QCTRL_HALT : 0u) |
          ((uint32_t)cfg->weight << HCE_QCTRL_WEIGHT_SHIFT));
  return HCE_OK;
}

void hce_queue_disable(hce_queue_t *q) { qwr(q, HCE_QREG_CTRL, 0u); }

uint32_t hce_queue_status(hce_queue_t *q) { return qrd(q, HCE_QREG_STATUS); }

/* Leaves HALT; the queue goes on with its first descriptor not yet launched. */
void hce_queue_restart(hce_queue_t *q) { qwr(q, HCE_QREG_CMD, HCE_QCMD_RESTART); }

/* Every descriptor up to the current SQ tail completes, queued ones ABORTED, running ones
 * ABORTED unless they finish first; the queue then halts until hce_queue_restart. */
void hce_queue_abort(hce_queue_t *q) { qwr(q, HCE_QREG_CMD, HCE_QCMD_ABORT); }

static bool alg_valid(enum hce_alg alg) {
  return ((unsigned)alg <= HCE_ALG_SHA512_256) ||
         (((unsigned)alg >= HCE_ALG_SHA3_224) && ((unsigned)alg <= HCE_ALG_CSHAKE256));
}

int hce_desc_hash(hce_desc_t *d, enum hce_alg alg, uint32_t tag, uint64_t src,
                  uint32_t src_len, uint64_t dst, uint32_t out_len) {
  if ((d == NULL) || !alg_valid(alg) || (src >= HCE_ADDR_LIMIT) || (dst >= HCE_ADDR_LIMIT)) {
    return HCE_E_INVAL;
  }
  memset(d, 0, sizeof(*d));
  d->op = HCE_OP_HASH;
  d->alg = (uint8_t)alg;
  d->flags = HCE_FLAG_FIRST | HCE_FLAG_LAST;
  d->tag = hce_le32(tag);
  d->out_len = hce_le32(out_len);
  d->src_addr = hce_le64(src);
  d->dst_addr = hce_le64(dst);
  d->src_len = hce_le32(src_len);
  return HCE_OK;
}

int hce_desc_cshake(hce_desc_t *d, enum hce_alg alg, uint32_t tag, uint64_t src,
                    uint32_t src_len, uint64_t dst, uint32_t out_len, uint64_t ns_addr,
                    uint16_t n_len, uint16_t s_len) {
  if (((alg != HCE_ALG_CSHAKE128) && (alg != HCE_ALG_CSHAKE256)) ||
      (ns_addr >= HCE_ADDR_LIMIT)) {
    return HCE_E_INVAL;
  }
  int rc = hce_desc_hash(d, alg, tag, src, src_len, dst, out_len);
  if (rc != HCE_OK) {
    return rc;
  }
  d->aux_addr = hce_le64(ns_addr);
  d->aux_len0 = hce_le16(n_len);
  d->aux_len1 = hce_le16(s_len);
  return HCE_OK;
}

/* The SAMPLE descriptor rules of the programming page ("SAMPLE jobs"). */
static bool sample_params_ok(unsigned n, unsigned g, unsigned w, uint32_t q, unsigned cb,
                             enum hce_sample_map map) {
  if ((g != 4u) && (g != 8u) && (g != 12u) && (g != 16u) && (g != 24u)) return false;
  if ((w == 0u) || (w > g) || (q == 0u) || (q > (1u << w))) return false;
  if ((n == 0u) || (n > HCE_SAMPLE_COEF_MAX)) return false;
  if ((cb != 2u) && (cb != 4u)) return false;
  if ((cb == 2u) && (q > 0x10000u)) return false;
  switch (map) {
    case HCE_SAMPLE_MAP_NONE: return true;
    case HCE_SAMPLE_MAP_ETA2: return (g == 4u) && (w == 4u) && (q == 15u);
    case HCE_SAMPLE_MAP_ETA4: return (g == 4u) && (w == 4u) && (q == 9u);
    default: return false;
  }
}

int hce_desc_sample(hce_desc_t *d, enum hce_alg alg, uint32_t tag, uint64_t seed,
                    uint32_t seed_len, uint64_t dst, unsigned n, unsigned g, unsigned w,
                    uint32_t q, unsigned coef_bytes, enum hce_sample_map map) {
  if (((alg != HCE_ALG_SHAKE128) && (alg != HCE_ALG_SHAKE256)) ||
      !sample_params_ok(n, g, w, q, coef_bytes, map)) {
    return HCE_E_INVAL;
  }
  int rc = hce_desc_hash(d, alg, tag, seed, seed_len, dst, (uint32_t)(n * coef_bytes));
  if (rc != HCE_OK) {
    return rc;
  }
  d->op = HCE_OP_SAMPLE;
  d->params.sample.coef_count = hce_le16((uint16_t)n);
  d->params.sample.group_bits = (uint8_t)g;
  d->params.sample.width_bits = (uint8_t)w;
  d->params.sample.modulus = hce_le32(q);
  d->params.sample.coef_fmt = (uint8_t)(coef_bytes | ((unsigned)map << 4));
  return HCE_OK;
}

int hce_desc_session(hce_desc_t *d, uint8_t ctx_slot, uint8_t session) {
  const uint8_t session_bits = HCE_FLAG_FIRST | HCE_FLAG_LAST | HCE_FLAG_SQUEEZE;
  if ((d == NULL) || ((session & ~session_bits) != 0u) ||
      (((session & HCE_FLAG_SQUEEZE) != 0u) && (session != HCE_FLAG_SQUEEZE))) {
    return HCE_E_INVAL;
  }
  d->flags = (uint8_t)((d->flags & ~session_bits) | session);
  d->ctx_slot = ctx_slot;
  return HCE_OK;
}

/* One SQ entry stays empty so that a full ring (tail + 1 == head) differs from an empty one. */
static uint32_t sq_room(const hce_queue_t *q) {
  return q->sq_mask - ((q->sq_tail - q->sq_head) & q->sq_mask);
}

uint32_t hce_sq_free(hce_queue_t *q) {
  q->sq_head = qrd(q, HCE_QREG_SQ_HEAD) & q->sq_mask;
  return sq_room(q);
}

/* Writes n descriptors at the SQ tail and rings the doorbell once. Nothing is written when
 * the ring lacks room for all n. */
int hce_submit(hce_queue_t *q, const hce_desc_t *descs, unsigned n) {
  if ((q == NULL) || ((descs == NULL) && (n != 0u))) {
    return HCE_E_INVAL;
  }
  if (n == 0u) {
    return HCE_OK;
  }
  if ((sq_room(q) < n) && (hce_sq_free(q) < n)) {
    return HCE_E_FULL;
  }
  for (unsigned i = 0; i < n; i++) {
    memcpy(&q->sq[q->sq_tail], &descs[i], sizeof(hce_desc_t));
    q->sq_tail = (q->sq_tail + 1u) & q->sq_mask;
  }
  fence(q->dev);
  qwr(q, HCE_QREG_SQ_TAIL, q->sq_tail);
  return HCE_OK;
}

/* Takes the record at the CQ head if its phase bit is the expected one. Returns 1 and fills
 * *cpl (CPU byte order) when a record was taken, 0 when the CQ holds no new record. */
int hce_poll(hce_queue_t *q, hce_cpl_t *cpl) {
  volatile hce_cpl_t *rec = &q->cq[q->cq_head];
  if ((rec->phase & HCE_CPL_PHASE) != q->phase) {
    return 0;
  }
  fence(q->dev);
  cpl->tag = hce_le32(rec->tag);
  cpl->sq_idx = hce_le16(rec->sq_idx);
  cpl->status = rec->status;
  cpl->phase = rec->phase;
  cpl->out_bytes = hce_le32(rec->out_bytes);
  cpl->detail = hce_le16(rec->detail);
  cpl->rsvd = hce_le16(rec->rsvd);
  q->cq_head = (q->cq_head + 1u) & q->cq_mask;
  if (q->cq_head == 0u) {
    q->phase ^= HCE_CPL_PHASE; /* the next pass writes the other phase */
  }
  fence(q->dev);
  qwr(q, HCE_QREG_CQ_HEAD, q->cq_head);
  return 1;
}

/* Returns 1 and fills *rec when the log held a record (and pops it), 0 when it was empty. A
 * set overflow flag is reported in rec->overflow and cleared with the pop. */
int hce_errlog_pop(hce_dev_t *dev, hce_errlog_rec_t *rec) {
  uint32_t st = rd(dev, HCE_REG_ERRLOG_STATUS);
  memset(rec, 0, sizeof(*rec));
  rec->overflow = (st & HCE_ERRLOG_OVERFLOW) != 0u;
  if (HCE_ERRLOG_COUNT(st) == 0u) {
    return 0;
  }
  uint32_t d0 = rd(dev, HCE_REG_ERRLOG_DATA0);
  uint32_t d2 = rd(dev, HCE_REG_ERRLOG_DATA2);
  rec->tag = rd(dev, HCE_REG_ERRLOG_DATA1);
  rec->status = (uint8_t)HCE_ERRLOG0_STATUS(d0);
  rec->ram = (uint8_t)HCE_ERRLOG0_RAM(d0);
  rec->queue = (uint8_t)HCE_ERRLOG0_QUEUE(d0);
  rec->sq_idx = (uint16_t)HCE_ERRLOG2_SQ_IDX(d2);
  rec->addr = (uint16_t)HCE_ERRLOG2_ADDR(d2);
  rec->no_job = (d0 & HCE_ERRLOG0_NO_JOB) != 0u;
  rec->dropped = (uint16_t)HCE_ERRLOG_DROPPED(st);
  wr(dev, HCE_REG_ERRLOG_POP, rec->overflow ? HCE_ERRLOG_POP_CLR_OVF : 0u);
  return 1;
}

uint32_t hce_intr_status(hce_dev_t *dev) { return rd(dev, HCE_REG_INTR_STATUS); }

/* Write-one-to-clear. Clear a CQ bit before polling that CQ, so a record that lands during
 * the poll raises the interrupt again instead of being missed. */
void hce_intr_clear(hce_dev_t *dev, uint32_t bits) { wr(dev, HCE_REG_INTR_RAW, bits); }

void hce_intr_enable(hce_dev_t *dev, uint32_t bits) { wr(dev, HCE_REG_INTR_MASK, bits); }

uint32_t hce_err_cause(hce_dev_t *dev) { return rd(dev, HCE_REG_ERR_CAUSE); }

void hce_err_cause_clear(hce_dev_t *dev, uint32_t causes) {
  wr(dev, HCE_REG_ERR_CAUSE, causes & HCE_ERR_CAUSE_ALL);
}

void hce_err_cause_enable(hce_dev_t *dev, uint32_t causes) {
  wr(dev, HCE_REG_ERR_CAUSE_EN, causes & HCE_ERR_CAUSE_ALL);
}

uint32_t hce_features(hce_dev_t *dev) { return rd(dev, HCE_REG_FEATURE); }

int hce_queue_irq_coalesce(hce_queue_t *q, unsigned count, unsigned timer) {
  if (count > 0xFFu || timer > 0xFFFFu) {
    return HCE_E_INVAL;
  }
  qwr(q, HCE_QREG_IRQ_COAL, HCE_IRQ_COAL(count, timer));
  return HCE_OK;
}

void hce_queue_counters(hce_queue_t *q, hce_queue_counters_t *c, bool clear) {
  c->completed = qrd(q, HCE_QREG_CPL_CNT);
  c->errors = qrd(q, HCE_QREG_ERR_CNT);
  if (clear) {
    qwr(q, HCE_QREG_CPL_CNT, 0u);
    qwr(q, HCE_QREG_ERR_CNT, 0u);
  }
}

int hce_key_load(hce_dev_t *dev, unsigned slot, const uint8_t *key, unsigned len,
                 uint32_t policy) {
  if ((slot >= dev->num_keys) || (len > 64u) || ((key == NULL) && (len != 0u)) ||
      (policy > 0xFFu)) {
    return HCE_E_INVAL;
  }
  for (unsigned w = 0; w < 16u; w++) {
    uint32_t v = 0;
    for (unsigned b = 0; b < 4u; b++) {
      unsigned i = 4u * w + b;
      if (i < len) {
        v |= (uint32_t)key[i] << (8u * b);
      }
    }
    wr(dev, HCE_REG_KEY_DATA(w), v);
  }
  wr(dev, HCE_REG_KEY_CTRL, (uint32_t)slot | ((uint32_t)len << 8) | (policy << 16) |
                                HCE_KEY_COMMIT);
  return HCE_OK;
}

int hce_key_zeroize(hce_dev_t *dev, unsigned slot) {
  if (slot >= dev->num_keys) {
    return HCE_E_INVAL;
  }
  wr(dev, HCE_REG_KEY_ZEROIZE, (uint32_t)slot | HCE_KEY_GO);
  return HCE_OK;
}

uint32_t hce_key_status(hce_dev_t *dev) { return rd(dev, HCE_REG_KEY_STATUS); }

uint32_t hce_key_pending(hce_dev_t *dev) { return rd(dev, HCE_REG_KEY_PENDING); }

int hce_tree_limit_set(hce_dev_t *dev, unsigned core, uint8_t limit) {
  if (core >= dev->num_cores) {
    return HCE_E_INVAL;
  }
  uint32_t v = rd(dev, HCE_EREG_TREE_LIMIT);
  v = (v & ~(0xFFu << (8u * core))) | ((uint32_t)limit << (8u * core));
  wr(dev, HCE_EREG_TREE_LIMIT, v);
  return HCE_OK;
}
