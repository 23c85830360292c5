/* Abacus-HCE register map: byte offsets in the AXI4-Lite space, field masks and shifts, and
 * the reset values of the register map specification (registers not listed reset to 0).
 * Offsets are those of the hardware package hce_pkg; the host test checks every offset
 * against it. All registers are 32 bits wide and are accessed as whole words. */
#ifndef HCE_REGS_H
#define HCE_REGS_H

#include <stdint.h>

#define HCE_ID_VALUE      0x48434531u /* "HCE1" */
#define HCE_VERSION_VALUE 0x00010000u /* [31:16] major, [15:0] minor */
#define HCE_VERSION_MAJOR(v) (((v) >> 16) & 0xFFFFu)

/* Global registers */
#define HCE_REG_ID          0x000u /* RO */
#define HCE_REG_VERSION     0x004u /* RO */
#define HCE_REG_CFG0        0x008u /* RO [7:0] cores [15:8] queues [23:16] contexts [31:24] keys */
#define HCE_REG_CFG1        0x00Cu /* RO [7:0] AXI data bytes [15:8] rd outst [23:16] wr outst
                                      [31:24] prefetch per queue */
#define HCE_REG_CFG2        0x010u /* RO [15:0] read buffer bytes [23:16] stack [31:24] window */
#define HCE_REG_CFG3        0x014u /* RO [7:0] AXI ID width [15:8] address width */
#define HCE_REG_FEATURE     0x018u /* RO functions of this build, HCE_FEAT_* bits */
#define HCE_REG_CTRL        0x020u /* RW [0] engine enable */
#define HCE_REG_STATUS      0x024u /* RO [0] idle */
#define HCE_REG_INTR_RAW    0x040u /* RW1C [NUM_QUEUES-1:0] CQ, [16] error */
#define HCE_REG_INTR_MASK   0x044u /* RW 1 = enabled */
#define HCE_REG_INTR_STATUS 0x048u /* RO raw & mask */
#define HCE_REG_ERR_CAUSE   0x04Cu /* RW1C causes of the error interrupt, HCE_ERR_CAUSE_* */
#define HCE_REG_ERR_CAUSE_EN 0x050u /* RW causes that set INTR_RAW[16]; reset: all */

#define HCE_CFG_FIELD(v, byte) (((v) >> (8u * (byte))) & 0xFFu)
#define HCE_CTRL_ENABLE     (1u << 0)
#define HCE_STATUS_IDLE     (1u << 0)
#define HCE_INTR_CQ(q)      (1u << (q))
#define HCE_INTR_ERR        (1u << 16) /* an enabled cause of HCE_REG_ERR_CAUSE occurred */
#define HCE_CFG3_VALUE      0x00003006u /* 6-bit AXI IDs, 48-bit addresses */
#define HCE_ERR_CAUSE_JOB   (1u << 0) /* record of a non-OK completion logged */
#define HCE_ERR_CAUSE_RAM   (1u << 1) /* no-job record of an uncorrectable RAM word logged */
#define HCE_ERR_CAUSE_OVF   (1u << 2) /* a record was dropped: the log was full */
#define HCE_ERR_CAUSE_ENTROPY (1u << 3) /* repeated seed word or entropy time-out (masked) */
#define HCE_ERR_CAUSE_INJ_REFUSED (1u << 5) /* an injection register write was refused */
#define HCE_ERR_CAUSE_KEY_REFUSED (1u << 6) /* a CSR key load or zeroize was refused */
#define HCE_ERR_CAUSE_FAULT (1u << 4) /* recompute mismatch (HCE_FEAT_VERIFY builds) */
#define HCE_ERR_CAUSE_ALL   0xFFu /* every bit of the register */
#define HCE_FEAT_SHA2       (1u << 0)
#define HCE_FEAT_SHA3       (1u << 1) /* SHA-3 and SHAKE */
#define HCE_FEAT_CSHAKE     (1u << 2)
#define HCE_FEAT_HMAC       (1u << 3)
#define HCE_FEAT_KMAC       (1u << 4)
#define HCE_FEAT_CHAIN      (1u << 5)
#define HCE_FEAT_TREE       (1u << 6)
#define HCE_FEAT_SESSIONS   (1u << 7) /* multi-part sessions (context store) */
#define HCE_FEAT_KEY_STORE  (1u << 8)
#define HCE_FEAT_PAIRING    (1u << 9) /* dual-lane pairing of SHA-224/256 jobs */
#define HCE_FEAT_PAR_RETRY  (1u << 10) /* retry after a single-group parity error */
#define HCE_FEAT_SCRUB_BUS  (1u << 11) /* scrubbing of the descriptor and read buffers */
#define HCE_FEAT_SCRUB_ENG  (1u << 12) /* scrubbing of the engine-domain RAMs */
#define HCE_FEAT_INJ_ENG    (1u << 13) /* injection into engine RAMs and state-bank parity */
#define HCE_FEAT_IRQ_COAL   (1u << 14) /* CQ interrupt coalescing */
#define HCE_FEAT_QUEUE_CNT  (1u << 15) /* per-queue completion and error counters */
#define HCE_FEAT_SAMPLE     (1u << 16) /* SAMPLE jobs (rejection sampling) */
#define HCE_FEAT_SHA2_2R    (1u << 17) /* two SHA-2 rounds per cycle */
#define HCE_FEAT_MASKED     (1u << 18) /* masked Keccak jobs (descriptor flag masked) */
#define HCE_FEAT_INLINE     (1u << 19) /* AXI4-Stream inline path (INLINE_EN) */
#define HCE_FEAT_VERIFY     (1u << 20) /* fault detection by recomputation (option) */
#define HCE_FEAT_CLK_GATE   (1u << 21) /* idle clock gating of the clusters */
#define HCE_FEAT_LOCKS      (1u << 22) /* injection and key-load locks */

/* Per-queue block q at HCE_QREG(q, offset) */
#define HCE_QREG_BASE       0x100u
#define HCE_QREG_STRIDE     0x040u
#define HCE_QREG(q, off)    (HCE_QREG_BASE + (uint32_t)(q) * HCE_QREG_STRIDE + (off))

#define HCE_QREG_SQ_BASE_LO 0x00u /* RW, 64-byte aligned (bits 5:0 read as zero) */
#define HCE_QREG_SQ_BASE_HI 0x04u /* RW, address bits 47:32 */
#define HCE_QREG_CQ_BASE_LO 0x08u /* RW, 16-byte aligned (bits 3:0 read as zero) */
#define HCE_QREG_CQ_BASE_HI 0x0Cu /* RW, address bits 47:32 */
#define HCE_QREG_SIZE       0x10u /* RW [3:0] log2 SQ entries, [11:8] log2 CQ entries */
#define HCE_QREG_SQ_TAIL    0x14u /* RW doorbell: software producer index */
#define HCE_QREG_SQ_HEAD    0x18u /* RO engine consumer index */
#define HCE_QREG_CQ_HEAD    0x1Cu /* RW software consumer index */
#define HCE_QREG_CQ_TAIL    0x20u /* RO engine producer index */
#define HCE_QREG_CTRL       0x24u /* RW [0] enable, [1] halt policy, [15:8] weight */
#define HCE_QREG_STATUS     0x28u /* RO [0] halted, [1] idle, [15:8] jobs in flight */
#define HCE_QREG_CMD        0x2Cu /* WO [0] restart, [1] abort; reads 0 */
#define HCE_QREG_IRQ_COAL   0x30u /* RW [7:0] count threshold, [31:16] timer (aclk cycles) */
#define HCE_QREG_CPL_CNT    0x34u /* WC completion records written */
#define HCE_QREG_ERR_CNT    0x38u /* WC non-OK completion records written */

#define HCE_QSIZE(sq_log2, cq_log2) (((uint32_t)(sq_log2) & 0xFu) | \
                                     (((uint32_t)(cq_log2) & 0xFu) << 8))
#define HCE_RING_LOG2_MIN   2u
#define HCE_RING_LOG2_MAX   12u
#define HCE_QCTRL_ENABLE    (1u << 0)
#define HCE_QCTRL_HALT      (1u << 1) /* 1: HALT on error, 0: CONTINUE */
#define HCE_QCTRL_VERIFY    (1u << 2) /* every job of the queue verified (HCE_FEAT_VERIFY) */
#define HCE_QCTRL_WEIGHT_SHIFT 8u
#define HCE_QCTRL_WEIGHT_MASK  (0xFFu << HCE_QCTRL_WEIGHT_SHIFT) /* 0 is read as 1 */
#define HCE_QSTATUS_HALTED  (1u << 0)
#define HCE_QSTATUS_IDLE    (1u << 1)
#define HCE_QSTATUS_INFLIGHT(v) (((v) >> 8) & 0xFFu)
#define HCE_QCMD_RESTART    (1u << 0)
#define HCE_QCMD_ABORT      (1u << 1)
#define HCE_QSIZE_RESET     0x00000202u /* 4-entry SQ and CQ */
#define HCE_QCTRL_RESET     0x00000100u /* disabled, CONTINUE, weight 1 */
#define HCE_QSTATUS_RESET   0x00000002u /* idle */
#define HCE_IRQ_COAL(count, timer) (((uint32_t)(count) & 0xFFu) | \
                                    (((uint32_t)(timer) & 0xFFFFu) << 16))

/* RAS: error log, ECC counters, injection, scrubbing */
#define HCE_REG_ERRLOG_STATUS 0x400u /* RO [7:0] entries, [8] overflow, [31:16] dropped */
#define HCE_REG_ERRLOG_DATA0  0x404u /* RO [7:0] status [11:8] RAM [14:12] queue [15] no job */
#define HCE_REG_ERRLOG_DATA1  0x408u /* RO tag */
#define HCE_REG_ERRLOG_DATA2  0x40Cu /* RO [15:0] SQ index, [31:16] RAM address or slot */
#define HCE_REG_ERRLOG_POP    0x410u /* WO any write pops the head record */
#define HCE_REG_CORR_CNT_BASE 0x420u /* WC one per RAM id; any write clears */
#define HCE_REG_CORR_CNT(ram) (HCE_REG_CORR_CNT_BASE + 4u * (uint32_t)(ram))
#define HCE_REG_INJECT        0x460u /* RW [3:0] RAM id [4] double [5] arm [9:8] core */
#define HCE_REG_INJECT_BITS   0x464u /* RW [7:0] bit a, [15:8] bit b */
#define HCE_REG_SCRUB_CTRL    0x468u /* RW [0] enable, [31:16] interval */
#define HCE_REG_LOCK          0x470u /* W1S [0] INJ_LOCK [1] KEY_CSR_LOCK; RO [8] INJ_EN */
#define HCE_REG_LOCK_CNT      0x474u /* [15:0] inj., [31:16] key refusals; write clears */
#define HCE_LOCK_INJ          (1u << 0) /* INJ_LOCK: injection registers locked until reset */
#define HCE_LOCK_KEY_CSR      (1u << 1) /* KEY_CSR_LOCK: CSR key loads refused until reset */
#define HCE_LOCK_INJ_EN       (1u << 8) /* RO: life-cycle injection enable (synchronized) */
#define HCE_LOCK_INJ_ALLOWED  (1u << 9) /* RO: INJ_EN and not INJ_LOCK */

/* Recomputation (builds with HCE_FEAT_VERIFY; unmapped otherwise) */
#define HCE_REG_VERIFY_CTRL    0x4A0u /* RW [0] mode, [9:8] reserved core */
#define HCE_REG_VERIFY_TIMEOUT 0x4A4u /* RW [23:0] compare time-out in eclk cycles, 0 = none */
#define HCE_VERIFY_RESERVED    (1u << 0) /* mode RESERVED (0: DYNAMIC) */
#define HCE_VERIFY_CORE(c)     (((uint32_t)(c) & 0x3u) << 8)

#define HCE_ERRLOG_COUNT(v)     ((v) & 0xFFu)
#define HCE_ERRLOG_OVERFLOW     (1u << 8)
#define HCE_ERRLOG_DROPPED(v)   (((v) >> 16) & 0xFFFFu)
#define HCE_ERRLOG_POP_CLR_OVF  (1u << 8) /* POP write data: also clear overflow and dropped */
#define HCE_ERRLOG_DEPTH        16u
#define HCE_ERRLOG_NO_JOB_SQ_IDX 0xFFFFu /* SQ index of a record no completion reports */
#define HCE_ERRLOG0_NO_JOB      (1u << 15)
#define HCE_ERRLOG0_STATUS(v)   ((v) & 0xFFu)
#define HCE_ERRLOG0_RAM(v)      (((v) >> 8) & 0xFu)
#define HCE_ERRLOG0_QUEUE(v)    (((v) >> 12) & 0x7u)
#define HCE_ERRLOG2_SQ_IDX(v)   ((v) & 0xFFFFu)
#define HCE_ERRLOG2_ADDR(v)     (((v) >> 16) & 0xFFFFu)
#define HCE_CORR_CNT_CORR(v)    ((v) & 0xFFFFu)
#define HCE_CORR_CNT_UNCORR(v)  (((v) >> 16) & 0xFFFFu)
#define HCE_INJECT_DBL          (1u << 4)
#define HCE_INJECT_ARM          (1u << 5)
#define HCE_INJECT_CORE_SHIFT   8u
#define HCE_SCRUB_ENABLE        (1u << 0)
#define HCE_SCRUB_INTERVAL_SHIFT 16u
#define HCE_SCRUB_CTRL_RESET    0x01000000u /* disabled, interval 256 eclk cycles */

/* Key load (write-only; key words read as zero) */
#define HCE_REG_KEY_DATA_BASE 0x500u /* WO 16 words, key byte 4i+j in word i bits 8j+7:8j */
#define HCE_REG_KEY_DATA(i)   (HCE_REG_KEY_DATA_BASE + 4u * (uint32_t)(i))
#define HCE_REG_KEY_CTRL      0x540u /* WO [7:0] slot [14:8] len [23:16] policy [31] commit */
#define HCE_REG_KEY_ZEROIZE   0x544u /* WO [7:0] slot [31] go (same staging as KEY_CTRL) */
#define HCE_REG_KEY_STATUS    0x548u /* RO [15:0] slot valid */
#define HCE_REG_KEY_PENDING   0x54Cu /* RO [15:0] load or zeroize pending */
#define HCE_KEY_COMMIT        (1u << 31)
#define HCE_KEY_GO            (1u << 31)
#define HCE_KEY_POL_SIDEBAND  (1u << 0) /* informational: loaded over the sideband port */
#define HCE_KEY_POL_HMAC256   (1u << 2) /* HMAC with SHA-224, SHA-256 */
#define HCE_KEY_POL_HMAC512   (1u << 3) /* HMAC with SHA-384, SHA-512, SHA-512/224, /256 */
#define HCE_KEY_POL_KMAC128   (1u << 4)
#define HCE_KEY_POL_KMAC256   (1u << 5)

/* Context store */
#define HCE_REG_CTX_INVALIDATE 0x580u /* WO [7:0] slot [31] go */
#define HCE_REG_CTX_VALID_LO   0x584u /* RO slot valid bits 31:0 */
#define HCE_REG_CTX_VALID_HI   0x588u /* RO slot valid bits 63:32 */

/* Inline stream registers (HCE_FEAT_INLINE builds; SLVERR otherwise) */
#define HCE_REG_INL_CTRL       0x4C0u /* RW [0] enable, [1] flush (W1 start, reads 1 busy) */
#define HCE_REG_INL_STATUS     0x4C4u /* RO [0] flush busy [1] idle [15:8] packets */
#define HCE_REG_INL_FREE       0x4C8u /* RO free packet-buffer bytes */
#define HCE_REG_INL_PKT_CNT    0x4CCu /* WC packets received (wraps) */
#define HCE_REG_INL_ERR_CNT    0x4D0u /* WC [15:0] STREAM_TID, [31:16] PACKET_TOO_LONG */
#define HCE_REG_INL_POISON_CNT 0x4D4u /* WC packets that left with a poisoned beat */
#define HCE_REG_INL_RING_SEL   0x4D8u /* RW [3:0] profile read by INL_RING_IDX */
#define HCE_REG_INL_RING_IDX   0x4DCu /* RO [15:0] next digest-ring index */
#define HCE_INL_CTRL_ENABLE    (1u << 0)
#define HCE_INL_CTRL_FLUSH     (1u << 1)
#define HCE_INL_PROFILES       16u
#define HCE_PRF_BASE           0x600u
#define HCE_PRF_STRIDE         0x020u
#define HCE_PRF_CTRL           0x00u /* [0] en [1] RECORD [3:2] op [7:4] alg [10:8] queue
                                        [23:16] key slot [31:24] WRR weight */
#define HCE_PRF_OUT_LEN        0x04u /* [15:0] output bytes, 0: the default */
#define HCE_PRF_MAX_LEN        0x08u /* maximum packet length in hashed bytes */
#define HCE_PRF_AUX_LO         0x0Cu /* string pointer bits 31:0 */
#define HCE_PRF_AUX_HI         0x10u /* [15:0] pointer bits 47:32, [31:16] aux_len0 */
#define HCE_PRF_LEN1           0x14u /* [15:0] aux_len1, [31:16] RECORD slot bytes */
#define HCE_PRF_RING_LO        0x18u /* RECORD digest-ring base bits 31:0 */
#define HCE_PRF_RING_HI        0x1Cu /* [15:0] base bits 47:32, [31:16] slot count */
#define HCE_PRF(tid, off)      (HCE_PRF_BASE + HCE_PRF_STRIDE * (uint32_t)(tid) + (off))
#define HCE_PRF_CTRL_VAL(en, record, op, alg, queue, key, weight) \
  (((uint32_t)(en) & 1u) | (((uint32_t)(record) & 1u) << 1) | (((uint32_t)(op) & 3u) << 2) | \
   (((uint32_t)(alg) & 0xFu) << 4) | (((uint32_t)(queue) & 7u) << 8) | \
   (((uint32_t)(key) & 0xFFu) << 16) | (((uint32_t)(weight) & 0xFFu) << 24))
#define HCE_CTX_GO             (1u << 31)

/* Offsets at or above this are engine-domain registers, forwarded over the CSR crossing */
#define HCE_ENG_REG_BASE 0x800u

/* Engine registers (ENG_REG_BASE + offset) */
#define HCE_EREG_RAS_DROPPED (HCE_ENG_REG_BASE + 0x24u) /* RO lost RAS events; write clears */
#define HCE_EREG_TREE_LIMIT  (HCE_ENG_REG_BASE + 0x28u) /* RW [8c+7:8c] stack limit, core c */
#define HCE_EREG_ENT_STATUS  (HCE_ENG_REG_BASE + 0x40u) /* RO core c: [4c] seeded, [4c+1]
                                                          reseed pending, [4c+2] waiting */
#define HCE_EREG_ENT_WAITS   (HCE_ENG_REG_BASE + 0x44u) /* RO core-cycles waited; write clears */
#define HCE_EREG_ENT_TIMEOUT (HCE_ENG_REG_BASE + 0x48u) /* RW eclk a masked job may wait, 0 off */
#define HCE_EREG_RESEED_PERMS (HCE_ENG_REG_BASE + 0x4Cu) /* RW [15:0] perms per seed, 0 never */
#define HCE_EREG_ENT_REPEAT  (HCE_ENG_REG_BASE + 0x50u) /* RO repeated seed words; write clears */
#define HCE_EREG_CG_CTRL     (HCE_ENG_REG_BASE + 0x80u) /* RW [0] idle clock gating disable */
#define HCE_EREG_CG_GATED(c) (HCE_ENG_REG_BASE + 0x84u + 4u * (c)) /* RO gated eclk, core c */

/* RAM identifiers (error log and counters) */
enum hce_ram_id {
  HCE_RAM_RD_BUF = 0,
  HCE_RAM_DESC_BUF = 1,
  HCE_RAM_CTX = 2,
  HCE_RAM_KEY = 3,
  HCE_RAM_NODE_STACK = 4,
  HCE_RAM_STATE_BANK = 5,
  HCE_RAM_MIDSTATE = 6, /* CHAIN/TREE midstate parity, one per core */
  HCE_RAM_PKT_BUF = 7, /* inline packet buffer (builds with INLINE_EN only) */
  HCE_NUM_RAM_IDS = 8,
  HCE_RAM_NONE = 15 /* error-log records of errors that are not RAM errors */
};

#endif /* HCE_REGS_H */
