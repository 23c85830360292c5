/* Host test of the Abacus-HCE driver against a fake register file.
 * Checks: header values against the hardware package (path in argv[1]); queue bring-up write
 * sequence; descriptor and completion-record bytes against layouts written by hand from the
 * programming model; doorbell values and SQ-full handling; CQ polling across phase flips at
 * the ring wrap; restart, abort, interrupt and error-log accesses. Exit status 0 only if every
 * check passed. */
#include <ctype.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hce_drv.h"

static int failures;
static int checks;
#define CHECK(c)                                                  \
  do {                                                            \
    checks++;                                                     \
    if (!(c)) {                                                   \
      failures++;                                                 \
      printf("FAIL %s:%d: %s\n", __FILE__, __LINE__, #c);         \
    }                                                             \
  } while (0)

/* ---- Fake register file: stores writes, logs them, models RW1C and the error-log pop ---- */
#define NREGS (0x1000 / 4)
typedef struct {
  uint32_t regs[NREGS];
  uint32_t off[64];
  uint32_t val[64];
  unsigned nwr;
  unsigned fence_at; /* write count at the last fence */
  unsigned fences;
} fake_t;

static uint32_t fake_rd(void *ctx, uint32_t off) { return ((fake_t *)ctx)->regs[off / 4]; }

static void fake_wr(void *ctx, uint32_t off, uint32_t val) {
  fake_t *f = ctx;
  if (f->nwr < 64) {
    f->off[f->nwr] = off;
    f->val[f->nwr] = val;
  }
  f->nwr++;
  if (off == HCE_REG_INTR_RAW) {
    f->regs[off / 4] &= ~val;
  } else if (off == HCE_REG_ERRLOG_POP) {
    uint32_t st = f->regs[HCE_REG_ERRLOG_STATUS / 4];
    st = (st & ~0xFFu) | ((HCE_ERRLOG_COUNT(st) - 1u) & 0xFFu);
    f->regs[HCE_REG_ERRLOG_STATUS / 4] = (val & HCE_ERRLOG_POP_CLR_OVF) ? (st & 0xFFu) : st;
  } else {
    f->regs[off / 4] = val;
  }
}

static void fake_fence(void *ctx) {
  fake_t *f = ctx;
  f->fences++;
  f->fence_at = f->nwr;
}

static fake_t fake;
static hce_dev_t dev;

static void fake_reset(void) {
  memset(&fake, 0, sizeof(fake));
  fake.regs[HCE_REG_ID / 4] = HCE_ID_VALUE;
  fake.regs[HCE_REG_VERSION / 4] = HCE_VERSION_VALUE;
  fake.regs[HCE_REG_CFG0 / 4] = 0x10400804u; /* 16 keys, 64 contexts, 8 queues, 4 cores */
  hce_mmio_t m = {fake_rd, fake_wr, fake_fence, &fake};
  CHECK(hce_init(&dev, &m) == HCE_OK);
  fake.nwr = 0;
}

/* ---- Header values against hce_pkg.sv ---- */
typedef struct {
  const char *name;
  unsigned long value;
  int seen;
} pkg_entry_t;

#define E(n) {#n, HCE_##n, 0}
static pkg_entry_t pkg_table[] = {
    E(ID_VALUE), E(VERSION_VALUE), E(RING_LOG2_MIN), E(RING_LOG2_MAX),
    E(REG_ID), E(REG_VERSION), E(REG_CFG0), E(REG_CFG1), E(REG_CFG2), E(REG_CFG3), E(REG_CTRL),
    E(REG_STATUS), E(REG_INTR_RAW), E(REG_INTR_MASK), E(REG_INTR_STATUS), E(QREG_BASE),
    E(QREG_STRIDE), E(QREG_SQ_BASE_LO), E(QREG_SQ_BASE_HI), E(QREG_CQ_BASE_LO),
    E(QREG_CQ_BASE_HI), E(QREG_SIZE), E(QREG_SQ_TAIL), E(QREG_SQ_HEAD), E(QREG_CQ_HEAD),
    E(QREG_CQ_TAIL), E(QREG_CTRL), E(QREG_STATUS), E(QREG_CMD), E(QREG_IRQ_COAL),
    E(QREG_CPL_CNT), E(QREG_ERR_CNT), E(REG_FEATURE), E(REG_ERR_CAUSE), E(REG_ERR_CAUSE_EN),
    E(ERRLOG_DEPTH), E(ERRLOG_NO_JOB_SQ_IDX), E(REG_ERRLOG_STATUS),
    E(REG_ERRLOG_DATA0), E(REG_ERRLOG_DATA1), E(REG_ERRLOG_DATA2), E(REG_ERRLOG_POP),
    E(REG_CORR_CNT_BASE), E(REG_INJECT), E(REG_INJECT_BITS), E(REG_SCRUB_CTRL), E(REG_LOCK),
    E(REG_LOCK_CNT), E(REG_VERIFY_CTRL), E(REG_VERIFY_TIMEOUT),
    E(REG_KEY_DATA_BASE), E(REG_KEY_CTRL), E(REG_KEY_ZEROIZE), E(REG_KEY_STATUS),
    E(REG_KEY_PENDING), E(REG_CTX_INVALIDATE), E(REG_CTX_VALID_LO), E(REG_CTX_VALID_HI),
    E(REG_INL_CTRL), E(REG_INL_STATUS), E(REG_INL_FREE), E(REG_INL_PKT_CNT),
    E(REG_INL_ERR_CNT), E(REG_INL_POISON_CNT), E(REG_INL_RING_SEL), E(REG_INL_RING_IDX),
    E(PRF_BASE), E(PRF_STRIDE), E(PRF_CTRL), E(PRF_OUT_LEN), E(PRF_MAX_LEN), E(PRF_AUX_LO),
    E(PRF_AUX_HI), E(PRF_LEN1), E(PRF_RING_LO), E(PRF_RING_HI),
    E(ENG_REG_BASE), E(OP_HASH), E(OP_HMAC), E(OP_KMAC), E(OP_CHAIN), E(OP_TREE), E(OP_SAMPLE),
    E(ALG_SHA224), E(ALG_SHA256), E(ALG_SHA384), E(ALG_SHA512), E(ALG_SHA512_224),
    E(ALG_SHA512_256), E(ALG_SHA3_224), E(ALG_SHA3_256), E(ALG_SHA3_384), E(ALG_SHA3_512),
    E(ALG_SHAKE128), E(ALG_SHAKE256), E(ALG_CSHAKE128), E(ALG_CSHAKE256), E(ST_OK),
    E(ST_DESC_INVALID), E(ST_DESC_BUS), E(ST_DESC_ECC), E(ST_DATA_BUS), E(ST_DATA_ECC),
    E(ST_WRITE_BUS), E(ST_STACK_ECC), E(ST_CTX_ECC), E(ST_CTX_INVALID), E(ST_KEY_EMPTY),
    E(ST_KEY_POLICY), E(ST_KEY_ZEROIZED), E(ST_KEY_ECC), E(ST_STATE_PARITY), E(ST_ABORTED),
    E(ST_UNSUPPORTED), E(ST_ENTROPY_TIMEOUT), E(ST_FAULT), E(ST_PACKET_TOO_LONG),
    E(ST_STREAM_TID), E(RAM_RD_BUF),
    E(RAM_DESC_BUF), E(RAM_CTX), E(RAM_KEY), E(RAM_NODE_STACK), E(RAM_STATE_BANK),
    E(RAM_MIDSTATE), E(RAM_PKT_BUF), E(RAM_NONE), E(NUM_RAM_IDS), E(ST_RETRY),
};
#define PKG_N (sizeof(pkg_table) / sizeof(pkg_table[0]))

/* Names with these prefixes in the package must all have a header value. */
static int tracked(const char *n) {
  static const char *pre[] = {"REG_", "QREG_", "OP_", "ALG_", "ST_", "RAM_"};
  for (unsigned i = 0; i < sizeof(pre) / sizeof(pre[0]); i++) {
    if (strncmp(n, pre[i], strlen(pre[i])) == 0) return 1;
  }
  return 0;
}

/* Parses "NAME = <literal>" with a literal 48, 'h100, 8'h0A, 4'd9 or 32'h4843_4531. */
static int parse_assign(char *line, char *name, unsigned long *value) {
  char *cmt = strstr(line, "//");
  if (cmt) *cmt = '\0';
  char *eq = strchr(line, '=');
  if (!eq || eq == line || eq[1] == '=') return 0;
  char *e = eq;
  while (e > line && isspace((unsigned char)e[-1])) e--;
  char *s = e;
  while (s > line && (isalnum((unsigned char)s[-1]) || s[-1] == '_')) s--;
  if (s == e || (size_t)(e - s) > 63) return 0;
  memcpy(name, s, (size_t)(e - s));
  name[e - s] = '\0';
  char *p = eq + 1;
  while (isspace((unsigned char)*p)) p++;
  int base = 10;
  char *tick = strchr(p, '\'');
  if (tick) {
    for (char *c = p; c < tick; c++) if (!isdigit((unsigned char)*c)) return 0;
    char b = (char)tolower((unsigned char)tick[1]);
    base = (b == 'h') ? 16 : (b == 'd') ? 10 : (b == 'b') ? 2 : 0;
    if (base == 0) return 0;
    p = tick + 2;
  }
  char digits[64];
  unsigned nd = 0;
  for (; *p && (isxdigit((unsigned char)*p) || *p == '_') && nd < 63; p++) {
    if (*p != '_') digits[nd++] = *p;
  }
  digits[nd] = '\0';
  while (isspace((unsigned char)*p)) p++;
  if (nd == 0 || (*p != ';' && *p != ',' && *p != '\0')) return 0;
  char *end;
  *value = strtoul(digits, &end, base);
  return *end == '\0';
}

static void test_pkg_values(const char *path) {
  FILE *fp = path ? fopen(path, "r") : NULL;
  CHECK(fp != NULL);
  if (!fp) return;
  char line[512];
  char name[64];
  unsigned long value;
  while (fgets(line, sizeof(line), fp)) {
    if (!parse_assign(line, name, &value)) continue;
    int known = 0;
    for (unsigned i = 0; i < PKG_N; i++) {
      if (strcmp(pkg_table[i].name, name) == 0 || (strncmp(name, "HCE_", 4) == 0 &&
                                                   strcmp(pkg_table[i].name, name + 4) == 0)) {
        known = 1;
        pkg_table[i].seen = 1;
        if (pkg_table[i].value != value) {
          printf("FAIL pkg %s = 0x%lx, header 0x%lx\n", name, value, pkg_table[i].value);
          failures++;
        }
      }
    }
    if (!known && tracked(name)) {
      printf("FAIL pkg %s = 0x%lx has no header value\n", name, value);
      failures++;
    }
    checks++;
  }
  fclose(fp);
  for (unsigned i = 0; i < PKG_N; i++) {
    if (!pkg_table[i].seen) printf("FAIL header %s not in the package\n", pkg_table[i].name);
    CHECK(pkg_table[i].seen);
  }
}

/* ---- Queue bring-up ---- */
static _Alignas(64) hce_desc_t sq_mem[16];
static _Alignas(16) hce_cpl_t cq_mem[8];
static hce_queue_t q;

static void setup(unsigned id, unsigned sq_log2, unsigned cq_log2) {
  fake_reset();
  memset(sq_mem, 0xEE, sizeof(sq_mem));
  memset(cq_mem, 0xFF, sizeof(cq_mem));
  hce_queue_cfg_t cfg = {sq_mem, 0x0000123480000040ull, cq_mem, 0x0000ABCD00001230ull,
                         sq_log2, cq_log2, 5, true};
  CHECK(hce_queue_setup(&dev, &q, id, &cfg) == HCE_OK);
}

static void test_queue_setup(void) {
  setup(2, 2, 3);
  const uint32_t b = HCE_QREG_BASE + 2 * HCE_QREG_STRIDE;
  const uint32_t exp_off[] = {0x24, 0x00, 0x04, 0x08, 0x0C, 0x10, 0x1C, 0x14, 0x24};
  const uint32_t exp_val[] = {0, 0x80000040, 0x1234, 0x00001230, 0xABCD, 0x0302, 0, 0, 0x0503};
  CHECK(fake.nwr == 9);
  for (unsigned i = 0; i < 9 && i < fake.nwr; i++) {
    CHECK(fake.off[i] == b + exp_off[i]);
    CHECK(fake.val[i] == exp_val[i]);
  }
  CHECK(fake.fence_at == 8); /* CQ cleared and fenced before the enable */
  for (unsigned i = 0; i < 8; i++) CHECK(cq_mem[i].phase == 0);
  CHECK(cq_mem[0].tag == 0 && cq_mem[7].rsvd == 0);
  hce_queue_cfg_t bad = {sq_mem, 0x1020, cq_mem, 0x1000, 2, 2, 1, false};
  CHECK(hce_queue_setup(&dev, &q, 0, &bad) == HCE_E_INVAL); /* SQ not 64-byte aligned */
  bad.sq_bus = 0x1000;
  bad.cq_log2 = 13;
  CHECK(hce_queue_setup(&dev, &q, 0, &bad) == HCE_E_INVAL);
  bad.cq_log2 = 2;
  CHECK(hce_queue_setup(&dev, &q, 8, &bad) == HCE_E_INVAL); /* only 8 queues */
  fake.regs[HCE_REG_ID / 4] = 0;
  hce_mmio_t m = {fake_rd, fake_wr, NULL, &fake};
  hce_dev_t d2;
  CHECK(hce_init(&d2, &m) == HCE_E_NODEV);
}

/* ---- Descriptor and record bytes, from the tables of the programming model ---- */
static void test_desc_bytes(void) {
  hce_desc_t d;
  static const uint8_t exp_hash[64] = {
      0x00, 0x09, 0x03, 0x00, 0x00, 0x00, 0x00, 0x00,  /* op, alg SHA3-256, first|last */
      0xD4, 0xC3, 0xB2, 0xA1, 0x20, 0x00, 0x00, 0x00,  /* tag, out_len 32 */
      0xBC, 0x9A, 0x78, 0x56, 0x34, 0x12, 0x00, 0x00,  /* src_addr */
      0x41, 0x00, 0x00, 0x80, 0x00, 0x00, 0x00, 0x00,  /* dst_addr */
      0x00, 0x00, 0x00, 0x00, 0x00, 0x00, 0x00, 0x00,  /* aux_addr */
      0x01, 0x10, 0x00, 0x00, 0x00, 0x00, 0x00, 0x00}; /* src_len 0x1001, aux lengths */
  CHECK(hce_desc_hash(&d, HCE_ALG_SHA3_256, 0xA1B2C3D4u, 0x123456789ABCull, 0x1001,
                      0x80000041ull, 32) == HCE_OK);
  CHECK(memcmp(&d, exp_hash, 64) == 0);

  static const uint8_t exp_cshake[48] = {
      0x00, 0x0F, 0x13, 0x00, 0x00, 0x00, 0x00, 0x00,  /* cSHAKE256, first|last|irq */
      0x07, 0x00, 0x00, 0x00, 0x00, 0x01, 0x00, 0x00,  /* tag 7, out_len 256 */
      0x00, 0x10, 0x00, 0x00, 0x00, 0x00, 0x00, 0x00,  /* src_addr */
      0x00, 0x20, 0x00, 0x00, 0x00, 0x00, 0x00, 0x00,  /* dst_addr */
      0x03, 0x30, 0x00, 0x00, 0x01, 0x00, 0x00, 0x00,  /* aux_addr: N then S */
      0x00, 0x00, 0x00, 0x00, 0x05, 0x00, 0x02, 0x01}; /* src_len 0, N 5, S 0x102 */
  CHECK(hce_desc_cshake(&d, HCE_ALG_CSHAKE256, 7, 0x1000, 0, 0x2000, 256, 0x100003003ull, 5,
                        0x102) == HCE_OK);
  d.flags |= HCE_FLAG_IRQ;
  CHECK(memcmp(&d, exp_cshake, 48) == 0);
  for (unsigned i = 48; i < 64; i++) CHECK(((uint8_t *)&d)[i] == 0);

  /* Session update on context 7, then CHAIN and TREE parameter bytes 48-63 */
  CHECK(hce_desc_hash(&d, HCE_ALG_SHA512_256, 1, 0, 8, 0, 0) == HCE_OK);
  CHECK(hce_desc_session(&d, 7, 0) == HCE_OK);
  CHECK(((uint8_t *)&d)[1] == 0x05 && ((uint8_t *)&d)[2] == 0x00 && ((uint8_t *)&d)[4] == 7);
  CHECK(hce_desc_session(&d, 7, HCE_FLAG_SQUEEZE | HCE_FLAG_LAST) == HCE_E_INVAL);
  d.params.chain.steps = 15;
  d.params.chain.ctr_off0 = 0x20;
  d.params.chain.ctr_off1 = 0xFF;
  d.params.chain.ctr_width = 4;
  d.params.chain.fb_off = 0x24;
  d.params.chain.fb_len = 32;
  d.params.chain.ctr_start = hce_le32(0x01020304u);
  d.params.chain.rsvd_hi = 0;
  static const uint8_t exp_chain[16] = {0x0F, 0x20, 0xFF, 0x04, 0x24, 0x20, 0x00, 0x00,
                                        0x04, 0x03, 0x02, 0x01, 0x00, 0x00, 0x00, 0x00};
  CHECK(memcmp((uint8_t *)&d + 48, exp_chain, 16) == 0);
  memset(&d.params, 0, sizeof(d.params));
  d.params.tree.leaf_count = hce_le16(0x0ABC);
  d.params.tree.child_off = 8;
  d.params.tree.height_off = 2;
  d.params.tree.index_off = 4;
  d.params.tree.node_len = 32;
  d.params.tree.scratch_addr = hce_le64(0xFFEEDDCC00ull);
  static const uint8_t exp_tree[16] = {0xBC, 0x0A, 0x00, 0x08, 0x02, 0x04, 0x20, 0x00,
                                       0x00, 0xCC, 0xDD, 0xEE, 0xFF, 0x00, 0x00, 0x00};
  CHECK(memcmp((uint8_t *)&d + 48, exp_tree, 16) == 0);

  CHECK(hce_desc_hash(&d, (enum hce_alg)6, 0, 0, 0, 0, 0) == HCE_E_INVAL);
  CHECK(hce_desc_hash(&d, HCE_ALG_SHA256, 0, 1ull << 48, 0, 0, 0) == HCE_E_INVAL);
  CHECK(hce_desc_cshake(&d, HCE_ALG_SHAKE256, 0, 0, 0, 0, 0, 0, 1, 1) == HCE_E_INVAL);
  for (int a = 0; a < 16; a++) {
    CHECK((hce_desc_hash(&d, (enum hce_alg)a, 0, 0, 0, 0, 0) == HCE_OK) == (a < 6 || a > 7));
  }

  /* Completion record bytes 0-15 decoded by the poller */
  setup(0, 2, 2);
  static const uint8_t rec[16] = {0x44, 0x33, 0x22, 0x11, 0x03, 0x02, 0x0C, 0x01,
                                  0x40, 0x00, 0x00, 0x00, 0x06, 0x05, 0x00, 0x00};
  memcpy(&cq_mem[0], rec, 16);
  hce_cpl_t c;
  CHECK(hce_poll(&q, &c) == 1);
  CHECK(c.tag == 0x11223344u && c.sq_idx == 0x0203 && c.status == HCE_ST_KEY_ZEROIZED);
  CHECK(c.out_bytes == 0x40 && c.detail == 0x0506 && (c.phase & HCE_CPL_PHASE));
}

/* ---- Submission: doorbell values, batching, SQ full, wrap ---- */
static void test_submit(void) {
  setup(3, 2, 3); /* 4 SQ entries, 3 usable */
  const uint32_t tail_reg = HCE_QREG(3, HCE_QREG_SQ_TAIL);
  hce_desc_t d[3];
  for (unsigned i = 0; i < 3; i++) {
    CHECK(hce_desc_hash(&d[i], HCE_ALG_SHA256, 100 + i, 0x1000, 64, 0x2000, 0) == HCE_OK);
  }
  fake.nwr = 0;
  CHECK(hce_submit(&q, &d[0], 1) == HCE_OK);
  CHECK(fake.nwr == 1 && fake.off[0] == tail_reg && fake.val[0] == 1);
  CHECK(fake.fence_at == 0); /* descriptor fenced before the doorbell */
  CHECK(memcmp(&sq_mem[0], &d[0], 64) == 0);
  fake.nwr = 0;
  CHECK(hce_submit(&q, &d[1], 2) == HCE_OK); /* one doorbell for the batch */
  CHECK(fake.nwr == 1 && fake.off[0] == tail_reg && fake.val[0] == 3);
  CHECK(memcmp(&sq_mem[1], &d[1], 64) == 0 && memcmp(&sq_mem[2], &d[2], 64) == 0);
  fake.nwr = 0;
  CHECK(hce_submit(&q, &d[0], 1) == HCE_E_FULL); /* engine head still 0 */
  CHECK(fake.nwr == 0 && ((uint8_t *)&sq_mem[3])[0] == 0xEE);
  fake.regs[HCE_QREG(3, HCE_QREG_SQ_HEAD) / 4] = 2;
  CHECK(hce_sq_free(&q) == 2);
  CHECK(hce_submit(&q, d, 3) == HCE_E_FULL);
  CHECK(hce_submit(&q, &d[1], 2) == HCE_OK); /* entries 3 and 0: tail wraps to 1 */
  CHECK(fake.nwr == 1 && fake.val[0] == 1);
  CHECK(memcmp(&sq_mem[3], &d[1], 64) == 0 && memcmp(&sq_mem[0], &d[2], 64) == 0);
}

/* ---- Completion polling across three phase flips ---- */
static void engine_post(unsigned *tail, uint8_t *phase, uint32_t tag) {
  hce_cpl_t r = {hce_le32(tag), hce_le16((uint16_t)*tail), HCE_ST_OK, *phase, 0, 0, 0};
  memcpy(&cq_mem[*tail], &r, sizeof(r));
  *tail = (*tail + 1u) & 3u;
  if (*tail == 0u) *phase ^= 1u;
}

static void test_cq_phase(void) {
  setup(1, 2, 2); /* 4 CQ entries */
  const uint32_t head_reg = HCE_QREG(1, HCE_QREG_CQ_HEAD);
  unsigned tail = 0;
  uint8_t phase = 1;
  hce_cpl_t c;
  fake.nwr = 0;
  CHECK(hce_poll(&q, &c) == 0); /* cleared ring: nothing new */
  for (uint32_t i = 0; i < 14; i++) {
    /* Up to three records ahead, then the consumer catches up with one fewer. */
    unsigned burst = 1u + (i % 3u);
    for (unsigned k = 0; k < burst; k++) engine_post(&tail, &phase, 1000 + 10 * i + k);
    for (unsigned k = 0; k < burst; k++) {
      unsigned head_before = q.cq_head;
      fake.nwr = 0;
      CHECK(hce_poll(&q, &c) == 1);
      CHECK(c.tag == 1000 + 10 * i + k && c.sq_idx == head_before);
      CHECK(fake.nwr == 1 && fake.off[0] == head_reg && fake.val[0] == ((head_before + 1) & 3));
    }
    /* The entry at the head holds the previous pass's phase: it must not be taken. */
    CHECK(hce_poll(&q, &c) == 0);
  }
  CHECK(q.cq_head == tail && q.phase == phase);
}

/* ---- Restart, abort, interrupts, error log ---- */
static void test_control(void) {
  setup(5, 2, 2);
  fake.nwr = 0;
  hce_queue_abort(&q);
  hce_queue_restart(&q);
  CHECK(fake.nwr == 2);
  CHECK(fake.off[0] == 0x100 + 5 * 0x40 + 0x2C && fake.val[0] == 2);
  CHECK(fake.off[1] == 0x100 + 5 * 0x40 + 0x2C && fake.val[1] == 1);
  fake.regs[HCE_QREG(5, HCE_QREG_STATUS) / 4] = 0x0301;
  CHECK(hce_queue_status(&q) & HCE_QSTATUS_HALTED);
  CHECK(HCE_QSTATUS_INFLIGHT(hce_queue_status(&q)) == 3);

  fake.regs[HCE_REG_INTR_RAW / 4] = HCE_INTR_ERR | HCE_INTR_CQ(5) | HCE_INTR_CQ(0);
  fake.regs[HCE_REG_INTR_STATUS / 4] = HCE_INTR_ERR | HCE_INTR_CQ(5);
  hce_intr_enable(&dev, HCE_INTR_ERR | 0xFFu);
  CHECK(fake.regs[HCE_REG_INTR_MASK / 4] == 0x100FFu);
  CHECK(hce_intr_status(&dev) == 0x10020u);
  hce_intr_clear(&dev, HCE_INTR_CQ(5));
  CHECK(fake.regs[HCE_REG_INTR_RAW / 4] == 0x10001u);

  hce_errlog_rec_t r;
  fake.regs[HCE_REG_ERRLOG_STATUS / 4] = 0x101; /* one record, overflow */
  fake.regs[HCE_REG_ERRLOG_DATA0 / 4] = (5u << 12) | (HCE_RAM_CTX << 8) | HCE_ST_CTX_ECC;
  fake.regs[HCE_REG_ERRLOG_DATA1 / 4] = 0xCAFEF00Du;
  fake.regs[HCE_REG_ERRLOG_DATA2 / 4] = 0x00370009u;
  fake.nwr = 0;
  CHECK(hce_errlog_pop(&dev, &r) == 1);
  CHECK(r.status == HCE_ST_CTX_ECC && r.ram == HCE_RAM_CTX && r.queue == 5);
  CHECK(r.tag == 0xCAFEF00Du && r.sq_idx == 9 && r.addr == 0x37 && r.overflow);
  CHECK(fake.nwr == 1 && fake.off[0] == HCE_REG_ERRLOG_POP && fake.val[0] == 0x100);
  CHECK(hce_errlog_pop(&dev, &r) == 0 && !r.overflow);
  CHECK(fake.nwr == 1); /* empty log: no pop */

  /* a no-job record with dropped records */
  fake.regs[HCE_REG_ERRLOG_STATUS / 4] = 0x00030101u;
  fake.regs[HCE_REG_ERRLOG_DATA0 / 4] = HCE_ERRLOG0_NO_JOB | (HCE_RAM_DESC_BUF << 8) |
                                        HCE_ST_DESC_ECC;
  fake.regs[HCE_REG_ERRLOG_DATA1 / 4] = 0u;
  fake.regs[HCE_REG_ERRLOG_DATA2 / 4] = 0x0012FFFFu;
  CHECK(hce_errlog_pop(&dev, &r) == 1);
  CHECK(r.no_job && r.sq_idx == HCE_ERRLOG_NO_JOB_SQ_IDX && r.addr == 0x12 && r.dropped == 3);
  CHECK(r.ram == HCE_RAM_DESC_BUF && r.status == HCE_ST_DESC_ECC && r.overflow);
}

/* ---- Error causes, features, coalescing and per-queue counters ---- */
static void test_periphery(void) {
  setup(6, 2, 2);
  fake.nwr = 0;
  fake.regs[HCE_REG_ERR_CAUSE / 4] = HCE_ERR_CAUSE_RAM | HCE_ERR_CAUSE_OVF;
  CHECK(hce_err_cause(&dev) == (HCE_ERR_CAUSE_RAM | HCE_ERR_CAUSE_OVF));
  hce_err_cause_clear(&dev, 0xFFFFFFFFu);
  CHECK(fake.nwr == 1 && fake.off[0] == HCE_REG_ERR_CAUSE && fake.val[0] == 0xFFu);
  hce_err_cause_enable(&dev, HCE_ERR_CAUSE_OVF);
  CHECK(fake.off[1] == HCE_REG_ERR_CAUSE_EN && fake.val[1] == 0x4u);
  fake.regs[HCE_REG_FEATURE / 4] = HCE_FEAT_SHA2 | HCE_FEAT_IRQ_COAL;
  CHECK(hce_features(&dev) == (HCE_FEAT_SHA2 | HCE_FEAT_IRQ_COAL));
  fake.nwr = 0;
  CHECK(hce_queue_irq_coalesce(&q, 8, 1000) == HCE_OK);
  CHECK(fake.nwr == 1 && fake.off[0] == HCE_QREG(6, HCE_QREG_IRQ_COAL));
  CHECK(fake.val[0] == (8u | 1000u << 16));
  CHECK(hce_queue_irq_coalesce(&q, 256, 0) == HCE_E_INVAL);
  CHECK(hce_queue_irq_coalesce(&q, 1, 0x10000) == HCE_E_INVAL);
  CHECK(fake.nwr == 1);
  fake.regs[HCE_QREG(6, HCE_QREG_CPL_CNT) / 4] = 41;
  fake.regs[HCE_QREG(6, HCE_QREG_ERR_CNT) / 4] = 2;
  hce_queue_counters_t c;
  hce_queue_counters(&q, &c, false);
  CHECK(c.completed == 41 && c.errors == 2 && fake.nwr == 1);
  hce_queue_counters(&q, &c, true);
  CHECK(fake.nwr == 3 && fake.off[1] == HCE_QREG(6, HCE_QREG_CPL_CNT));
  CHECK(fake.off[2] == HCE_QREG(6, HCE_QREG_ERR_CNT));
}

/* Key load, zeroize and status, and the node-stack limit. */
static void test_keys(void) {
  fake_reset();
  uint8_t key[37];
  for (unsigned i = 0; i < sizeof(key); i++) key[i] = (uint8_t)(0xA0u + i);
  CHECK(hce_key_load(&dev, 15, key, sizeof(key), HCE_KEY_POL_HMAC256 | HCE_KEY_POL_KMAC256) ==
        HCE_OK);
  CHECK(fake.nwr == 17);
  for (unsigned w = 0; w < 16 && w < fake.nwr; w++) {
    uint32_t want = 0;
    for (unsigned b = 0; b < 4; b++) {
      unsigned i = 4 * w + b;
      if (i < sizeof(key)) want |= (uint32_t)key[i] << (8 * b);
    }
    CHECK(fake.off[w] == 0x500 + 4 * w && fake.val[w] == want);
  }
  CHECK(fake.off[16] == 0x540 && fake.val[16] == (15u | 37u << 8 | 0x24u << 16 | 1u << 31));
  fake.nwr = 0;
  CHECK(hce_key_load(&dev, 16, key, 8, 0) == HCE_E_INVAL);
  CHECK(hce_key_load(&dev, 0, key, 65, 0) == HCE_E_INVAL);
  CHECK(hce_key_load(&dev, 0, NULL, 8, 0) == HCE_E_INVAL);
  CHECK(hce_key_zeroize(&dev, 16) == HCE_E_INVAL);
  CHECK(fake.nwr == 0);
  CHECK(hce_key_load(&dev, 0, NULL, 0, HCE_KEY_POL_HMAC512) == HCE_OK);
  CHECK(fake.nwr == 17 && fake.val[0] == 0 && fake.val[16] == (0x08u << 16 | 1u << 31));
  fake.nwr = 0;
  CHECK(hce_key_zeroize(&dev, 3) == HCE_OK);
  CHECK(fake.nwr == 1 && fake.off[0] == 0x544 && fake.val[0] == (3u | 1u << 31));
  fake.regs[HCE_REG_KEY_STATUS / 4] = 0x8001;
  fake.regs[HCE_REG_KEY_PENDING / 4] = 0x0008;
  CHECK(hce_key_status(&dev) == 0x8001 && hce_key_pending(&dev) == 0x0008);
  fake.regs[HCE_EREG_TREE_LIMIT / 4] = 0x11223344u;
  CHECK(hce_tree_limit_set(&dev, 2, 0x05) == HCE_OK);
  CHECK(fake.regs[HCE_EREG_TREE_LIMIT / 4] == 0x11053344u);
  CHECK(hce_tree_limit_set(&dev, 4, 1) == HCE_E_INVAL);
  CHECK(HCE_EREG_TREE_LIMIT == 0x828u);
}

/* SAMPLE descriptor builder: the byte image and the rules. */
static void test_desc_sample(void) {
  hce_desc_t d;
  CHECK(hce_desc_sample(&d, HCE_ALG_SHAKE128, 7, 0x1000, 34, 0x2000, 256, 12, 12, 3329, 2,
                        HCE_SAMPLE_MAP_NONE) == HCE_OK);
  const uint8_t *b = (const uint8_t *)&d;
  CHECK(b[0] == HCE_OP_SAMPLE && b[1] == HCE_ALG_SHAKE128 && b[2] == 0x03);
  CHECK(b[12] == 0x00 && b[13] == 0x02); /* out_len 512 */
  CHECK(b[48] == 0x00 && b[49] == 0x01 && b[50] == 12 && b[51] == 12);
  CHECK(b[52] == 0x01 && b[53] == 0x0D && b[54] == 0 && b[55] == 0 && b[56] == 0x02);
  for (unsigned i = 57; i < 64; i++) CHECK(b[i] == 0);
  CHECK(hce_desc_sample(&d, HCE_ALG_SHAKE256, 0, 0, 66, 0, 256, 4, 4, 15, 4,
                        HCE_SAMPLE_MAP_ETA2) == HCE_OK);
  CHECK(b[56] == 0x14);
  CHECK(hce_desc_sample(&d, HCE_ALG_SHAKE128, 0, 0, 34, 0, 256, 24, 23, 8380417u, 2,
                        HCE_SAMPLE_MAP_NONE) == HCE_E_INVAL); /* 2-byte, q > 2^16 */
  CHECK(hce_desc_sample(&d, HCE_ALG_SHA3_256, 0, 0, 34, 0, 256, 12, 12, 3329, 2,
                        HCE_SAMPLE_MAP_NONE) == HCE_E_INVAL);
  CHECK(hce_desc_sample(&d, HCE_ALG_SHAKE128, 0, 0, 34, 0, 1025, 12, 12, 3329, 2,
                        HCE_SAMPLE_MAP_NONE) == HCE_E_INVAL);
  CHECK(hce_desc_sample(&d, HCE_ALG_SHAKE128, 0, 0, 34, 0, 256, 10, 10, 1000, 2,
                        HCE_SAMPLE_MAP_NONE) == HCE_E_INVAL);
  CHECK(hce_desc_sample(&d, HCE_ALG_SHAKE256, 0, 0, 34, 0, 256, 4, 4, 9, 2,
                        HCE_SAMPLE_MAP_ETA2) == HCE_E_INVAL);
}

int main(int argc, char **argv) {
  test_pkg_values(argc > 1 ? argv[1] : NULL);
  test_queue_setup();
  test_desc_bytes();
  test_submit();
  test_periphery();
  test_cq_phase();
  test_control();
  test_keys();
  test_desc_sample();
  printf("%s: %d checks, %d failed\n", failures ? "FAIL" : "PASS", checks, failures);
  return failures ? 1 : 0;
}
