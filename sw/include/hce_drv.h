/* Abacus-HCE bare-metal driver: queue bring-up, descriptor builders, submission, completion
 * polling, restart and abort, error log and interrupts. No OS, no allocation, no globals.
 * Register access goes through the hce_mmio_t hooks, so the same code runs on any SoC bus or
 * against a test harness. Ring memory is supplied by the caller. The driver does not lock:
 * one caller owns a queue at a time (one thread, or an interrupt handler with the submitter
 * masked). */
#ifndef HCE_DRV_H
#define HCE_DRV_H

#include <stdbool.h>
#include <stdint.h>

#include "hce_desc.h"
#include "hce_regs.h"

/* Return codes */
#define HCE_OK      0
#define HCE_E_INVAL (-1) /* argument out of range or misaligned */
#define HCE_E_NODEV (-2) /* ID or major version does not match */
#define HCE_E_FULL  (-3) /* not enough free SQ entries */

/* Register access hooks. offset is a byte offset in the AXI4-Lite space. fence, if not NULL,
 * must make ring-memory writes visible to the engine before the next MMIO write, and MMIO
 * reads and ring-memory reads complete in program order (a full barrier, plus cache cleaning
 * or invalidation where the rings are cached and the interconnect is not coherent). */
typedef struct {
  uint32_t (*read32)(void *ctx, uint32_t offset);
  void (*write32)(void *ctx, uint32_t offset, uint32_t value);
  void (*fence)(void *ctx);
  void *ctx;
} hce_mmio_t;

typedef struct {
  hce_mmio_t mmio;
  uint8_t num_cores;
  uint8_t num_queues;
  uint8_t num_contexts;
  uint8_t num_keys;
} hce_dev_t;

/* Ring placement for hce_queue_setup. CPU pointers and bus addresses name the same memory. */
typedef struct {
  hce_desc_t *sq;     /* 2**sq_log2 descriptors */
  uint64_t sq_bus;    /* 64-byte aligned, below 2**48 */
  hce_cpl_t *cq;      /* 2**cq_log2 records */
  uint64_t cq_bus;    /* 16-byte aligned, below 2**48 */
  unsigned sq_log2;   /* 2..12 */
  unsigned cq_log2;   /* 2..12 */
  uint8_t weight;     /* weighted round-robin share, 0 is read as 1 */
  bool halt_on_error; /* true: HALT policy, false: CONTINUE */
} hce_queue_cfg_t;

/* Software state of one queue */
typedef struct {
  hce_dev_t *dev;
  unsigned id;
  hce_desc_t *sq;
  volatile hce_cpl_t *cq;
  uint32_t sq_mask;
  uint32_t cq_mask;
  uint32_t sq_tail; /* next SQ entry software writes */
  uint32_t sq_head; /* engine SQ head as last read */
  uint32_t cq_head; /* next CQ entry software reads */
  uint8_t phase;    /* phase bit a new record at cq_head carries */
} hce_queue_t;

/* One error-log record */
typedef struct {
  uint8_t status; /* enum hce_status */
  uint8_t ram;    /* enum hce_ram_id */
  uint8_t queue;
  uint16_t sq_idx;
  uint16_t addr; /* RAM address or slot, else the completion's detail */
  uint32_t tag;  /* no-job record: the core of a per-core RAM, else 0 */
  bool no_job;   /* an uncorrectable RAM word found by a scrubber; no completion reports it */
  bool overflow; /* records were dropped since the overflow flag was last cleared */
  uint16_t dropped; /* records dropped since then (saturates at 0xFFFF) */
} hce_errlog_rec_t;

/* Per-queue completion counters */
typedef struct {
  uint32_t completed; /* completion records written */
  uint32_t errors;    /* of those, records with a status other than OK */
} hce_queue_counters_t;

/* Device */
int hce_init(hce_dev_t *dev, const hce_mmio_t *mmio);
void hce_enable(hce_dev_t *dev, bool on);
bool hce_idle(hce_dev_t *dev);

/* Queues */
int hce_queue_setup(hce_dev_t *dev, hce_queue_t *q, unsigned id, const hce_queue_cfg_t *cfg);
void hce_queue_disable(hce_queue_t *q);
uint32_t hce_queue_status(hce_queue_t *q);
void hce_queue_restart(hce_queue_t *q);
void hce_queue_abort(hce_queue_t *q);
/* CQ interrupt coalescing: raise the queue's interrupt after count completions that asked for
 * it, or timer aclk cycles after the first of them, whichever is first. count 0 or 1: every
 * completion (the reset setting); timer 0: no timer. */
int hce_queue_irq_coalesce(hce_queue_t *q, unsigned count, unsigned timer);
/* Read the queue's completion counters; clear them after the read if clear is set (events
 * between the two reads and the clears are lost to this reading only if clear is set). */
void hce_queue_counters(hce_queue_t *q, hce_queue_counters_t *c, bool clear);

/* Descriptor builders: a one-shot HASH job (flags first|last). out_len 0 selects the
 * algorithm's default length. hce_desc_cshake takes N (n_len bytes) followed by S (s_len
 * bytes) in one buffer at ns_addr. */
int hce_desc_hash(hce_desc_t *d, enum hce_alg alg, uint32_t tag, uint64_t src,
                  uint32_t src_len, uint64_t dst, uint32_t out_len);
int hce_desc_cshake(hce_desc_t *d, enum hce_alg alg, uint32_t tag, uint64_t src,
                    uint32_t src_len, uint64_t dst, uint32_t out_len, uint64_t ns_addr,
                    uint16_t n_len, uint16_t s_len);
/* SAMPLE job: N coefficients (coef_bytes 2 or 4, little-endian) of SHAKE128/256(seed) to dst,
 * candidates of g bits masked to w bits and kept while below q, value map enum
 * hce_sample_map. Checks the descriptor rules (HCE_E_INVAL on a violation); out_len is set to
 * N x coef_bytes. ML-KEM SampleNTT: SHAKE128, g = w = 12, q = 3329, N = 256, 2 bytes;
 * ML-DSA RejNTTPoly: SHAKE128, g = 24, w = 23, q = 8380417, 4 bytes. */
int hce_desc_sample(hce_desc_t *d, enum hce_alg alg, uint32_t tag, uint64_t seed,
                    uint32_t seed_len, uint64_t dst, unsigned n, unsigned g, unsigned w,
                    uint32_t q, unsigned coef_bytes, enum hce_sample_map map);
/* Turn a built descriptor into a session part: session is HCE_FLAG_FIRST (init), 0 (update),
 * HCE_FLAG_LAST (final), HCE_FLAG_FIRST | HCE_FLAG_LAST or HCE_FLAG_SQUEEZE. */
int hce_desc_session(hce_desc_t *d, uint8_t ctx_slot, uint8_t session);

/* Submission and completion */
uint32_t hce_sq_free(hce_queue_t *q);
int hce_submit(hce_queue_t *q, const hce_desc_t *descs, unsigned n);
int hce_poll(hce_queue_t *q, hce_cpl_t *cpl);

/* Error log and interrupts */
int hce_errlog_pop(hce_dev_t *dev, hce_errlog_rec_t *rec);
uint32_t hce_intr_status(hce_dev_t *dev);
/* Causes of the error interrupt: read, clear (write-one-to-clear) and enable */
uint32_t hce_err_cause(hce_dev_t *dev);
void hce_err_cause_clear(hce_dev_t *dev, uint32_t causes);
void hce_err_cause_enable(hce_dev_t *dev, uint32_t causes);
uint32_t hce_features(hce_dev_t *dev);
void hce_intr_clear(hce_dev_t *dev, uint32_t bits);
void hce_intr_enable(hce_dev_t *dev, uint32_t bits);

/* Key slots. A load writes the 16 KEY_DATA words (len bytes of key, the rest zero) and commits
 * it with the policy (HCE_KEY_POL_* bits); a zeroize clears the slot. Both go through one
 * staging register: a later key write waits in the bus until the key store has taken the
 * operation. The slot changes once every job that holds it has ended (KEY_PENDING shows the
 * wait); poll hce_key_status for the result. Keys are never readable. */
int hce_key_load(hce_dev_t *dev, unsigned slot, const uint8_t *key, unsigned len,
                 uint32_t policy);
int hce_key_zeroize(hce_dev_t *dev, unsigned slot);
uint32_t hce_key_status(hce_dev_t *dev);  /* bit s: slot s holds a key */
uint32_t hce_key_pending(hce_dev_t *dev); /* bit s: a load or zeroize of slot s waits */
/* Node-stack limit of a core's TREE jobs (0: no register limit). */
int hce_tree_limit_set(hce_dev_t *dev, unsigned core, uint8_t limit);

#endif /* HCE_DRV_H */
