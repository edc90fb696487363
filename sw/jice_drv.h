/* jice_drv.h: small bare-metal driver of the Jerez-ICE look-aside rings.
 *
 * Covers ring setup, descriptor post (GCM, AES-XTS and key import), completion poll,
 * interrupt acknowledge, queue stop and flush, the PN event FIFO, the context attribute
 * window and the receive next PN raise.
 * Record layouts are those of the specification, section "Memory and record formats";
 * register offsets come from jice_regs.h (generated from rtl/pkg/jice_reg_pkg.sv).
 *
 * Keys: keys never travel over APB. Install, zeroize and zeroize-all are commands of the
 * dedicated key-load port, driven by the HSM, which also carries the SSCI and salt of a
 * context with extended packet numbers; no register accepts or returns key, H, SSCI or salt
 * bits. Software sees only STATUS.KEY_BUSY, the IRQ_STATUS key-command bit and, per context,
 * the valid and pending flags, key size, XPN flag and usage policy (CTX_STATUS), and reads or
 * writes the non-secret attributes (SCI, PNs, replay window) through the attribute window.
 *
 * Platform hooks (define before including to override):
 *   JICE_WMB()  order normal-memory writes before a following MMIO write (doorbell)
 *   JICE_RMB()  order an MMIO or ring read before following reads of the ring entry
 * The driver takes physical (bus) addresses from the caller and never translates them.
 *
 * Register access: every register read and write of the driver goes through one read and
 * one write function given the register's byte offset (the JICE_REG_* and JICE_Q_REG values
 * of jice_regs.h). Without JICE_REG_HOOKS they are volatile 32-bit loads and stores at the
 * base given to jice_init. With JICE_REG_HOOKS defined at compile time the driver makes no
 * MMIO access of its own and calls instead two functions that the platform provides (a bus
 * bridge, or a simulator that makes each call an APB access):
 *   uint32_t jice_platform_reg_rd(volatile uint32_t *base, uint32_t off);
 *   void jice_platform_reg_wr(volatile uint32_t *base, uint32_t off, uint32_t val);
 * base is the pointer given to jice_init, passed unchanged and never dereferenced by the
 * driver (NULL is then allowed); off is the byte offset. Each call completes its access
 * before it returns, in the order of the calls. The rings stay normal memory, reached
 * through the pointers given to jice_ring_setup. This header gives its functions and the
 * two hooks C linkage, so a C++ platform defines the hooks after including it.
 *
 * JICE_IDLE_POLLS (default 100000; define to override, at least 1): jice_ring_setup reads
 * Q_STATUS at most this many times while it waits for the disabled queue to become idle. */
#ifndef JICE_DRV_H
#define JICE_DRV_H

#include <stddef.h>
#include <stdint.h>

#include "jice_regs.h"

#ifndef JICE_WMB
#define JICE_WMB() __sync_synchronize()
#endif
#ifndef JICE_RMB
#define JICE_RMB() __sync_synchronize()
#endif

#ifndef JICE_IDLE_POLLS
#define JICE_IDLE_POLLS 100000
#endif
#if JICE_IDLE_POLLS < 1
#error "JICE_IDLE_POLLS must be at least 1"
#endif

#ifdef __cplusplus
extern "C" {
#endif

#ifdef JICE_REG_HOOKS
/* Provided by the platform (see the header comment): one register access each. */
uint32_t jice_platform_reg_rd(volatile uint32_t *base, uint32_t off);
void jice_platform_reg_wr(volatile uint32_t *base, uint32_t off, uint32_t val);
#endif

#define JICE_MAX_QUEUES 8u
#define JICE_DESC_BYTES 64u
#define JICE_CPL_BYTES  16u

/* Return codes of the driver functions. */
#define JICE_OK      0
#define JICE_EINVAL  (-1) /* argument out of range */
#define JICE_EFULL   (-2) /* descriptor ring full */
#define JICE_EDEV    (-3) /* wrong ID or unsupported version */
#define JICE_EBUSY   (-4) /* operation still in progress */

/* Completion status codes. */
enum jice_status {
  JICE_ST_OK = 0,
  JICE_ST_AUTH_FAIL = 1,
  JICE_ST_DESC_MALFORMED = 2,
  JICE_ST_CTX_INVALID = 3,
  JICE_ST_POLICY_DENIED = 4,
  JICE_ST_RD_SLVERR = 5,
  JICE_ST_RD_DECERR = 6,
  JICE_ST_WR_SLVERR = 7,
  JICE_ST_WR_DECERR = 8,
  JICE_ST_SG_MISMATCH = 9,
  JICE_ST_ABORTED = 10,
  JICE_ST_PN_INVALID = 11,  /* inline frames */
  JICE_ST_REPLAY = 12,      /* inline frames */
  JICE_ST_UNWRAP_FAIL = 13, /* key import: the blob failed its integrity, length or pad */
  JICE_ST_KEY_REFUSED = 14  /* key import: the install was refused (XTS Key1 equal to Key2) */
};

/* Completion error phase of a key import's blob read (the other phases: "Completion record"). */
#define JICE_PH_BLOB 11u

/* Descriptor algorithm (CTRL[15:13]) and context usage (CTX_STATUS[9:8]). */
enum jice_alg {
  JICE_ALG_GCM = 0,
  JICE_ALG_CMAC = 1,
  JICE_ALG_XTS = 2,
  JICE_ALG_KW_IMPORT = 3,
  JICE_ALG_KWP_IMPORT = 4
};
enum jice_usage { JICE_USE_GCM = 0, JICE_USE_CMAC = 1, JICE_USE_XTS = 2, JICE_USE_KEK = 3 };

/* XTS data-unit size (CTRL[7:6]). */
enum jice_du_size { JICE_DU_WHOLE = 0, JICE_DU_512 = 1, JICE_DU_4K = 2 };

/* One look-aside job, serialized by jice_desc_post into the 64-byte descriptor. */
struct jice_job {
  uint8_t alg;       /* enum jice_alg: JICE_ALG_GCM for GCM and GMAC jobs */
  uint8_t ctx;       /* context index */
  uint8_t decrypt;   /* 0 encrypt / GMAC generate, 1 decrypt / GMAC verify */
  uint8_t tag_len;   /* 4, 8 or 12..16 */
  uint8_t iv_len;    /* 1..64 (1..16 when iv_inline) */
  uint8_t iv_inline; /* IV in the descriptor */
  uint8_t aad_sg;    /* aad_ptr is an SG list of aad_cnt entries */
  uint8_t src_sg;
  uint8_t dst_sg;
  uint8_t irq;       /* completion counts toward the queue interrupt */
  uint16_t aad_cnt;  /* SG entry counts, 0..1023 */
  uint16_t src_cnt;
  uint16_t dst_cnt;
  uint64_t cookie;
  uint32_t aad_len;  /* bytes, below 16 MiB */
  uint32_t pld_len;
  uint8_t iv[16];    /* inline IV, byte 0 first */
  uint64_t iv_ptr;   /* IV address when not inline */
  uint64_t aad_ptr;
  uint64_t src_ptr;  /* decryption: the expected tag follows the payload */
  uint64_t dst_ptr;  /* encryption: the tag is written after the payload */
};

/* One completion record, parsed. */
struct jice_cpl {
  uint64_t cookie;
  uint8_t status;    /* enum jice_status */
  uint8_t err_phase;
  uint8_t queue;
  uint8_t ctx;
  uint32_t bytes;    /* destination bytes written with an OKAY response */
};

/* Non-secret context attributes and the read-only context status. */
struct jice_ctx_attr {
  uint64_t sci;
  uint64_t tx_pn;    /* last transmitted PN; a 32-bit PN context uses the low half */
  uint64_t pn_thr;   /* PN threshold */
  uint64_t rx_pn;    /* receive next PN; 2^32 once a 32-bit PN context is exhausted */
  uint32_t window;
  uint8_t replay_en;
};

struct jice_ctx_info {
  uint8_t valid;     /* usable by jobs */
  uint8_t pending;   /* install or zeroize in progress */
  uint8_t key_size;  /* 0 AES-128, 1 AES-192, 2 AES-256 */
  uint8_t xpn;       /* extended packet numbers (set by the install) */
  uint8_t usage;     /* enum jice_usage (set by the install or import) */
  uint16_t policy;
};

/* One key import, serialized by jice_import_post into the 64-byte descriptor. */
struct jice_import {
  uint8_t kek_ctx;   /* CTX: the KEK context */
  uint8_t tgt_ctx;   /* TGT_CTX: the target context, not kek_ctx */
  uint8_t padded;    /* 0 KW (ALG 3), 1 KWP (ALG 4) */
  uint8_t key_size;  /* 0 AES-128, 1 AES-192, 2 AES-256 */
  uint8_t usage;     /* enum jice_usage */
  uint8_t xpn;       /* extended packet numbers, usage GCM only */
  uint16_t policy;   /* usage policy of the target */
  uint8_t ssci[4];   /* XPN: SSCI, first byte first; zero otherwise */
  uint8_t irq;       /* completion counts toward the queue interrupt */
  uint64_t cookie;
  uint64_t blob_ptr; /* wrapped blob, any byte alignment */
  uint32_t blob_len; /* jice_import_blob_len() of the attributes */
};

/* One AES-XTS job (ALG 2), serialized by jice_xts_post into the 64-byte descriptor. The
 * payload is cut into data units of du_size bytes (or one unit); unit u takes the tweak value
 * tweak + u. The output has the input's length (no tag). */
struct jice_xts_job {
  uint8_t ctx;          /* an XTS context (usage JICE_USE_XTS) */
  uint8_t decrypt;      /* 0 encrypt, 1 decrypt */
  uint8_t du_size;      /* enum jice_du_size */
  uint8_t irq;          /* completion counts toward the queue interrupt */
  uint8_t tweak[16];    /* tweak value of the first data unit, little-endian bytes (byte 0
                           the least significant), as IEEE Std 1619-2018 gives it */
  uint64_t cookie;
  uint64_t src, dst;    /* payload addresses, or SG lists with src_sg, dst_sg */
  uint32_t len;         /* PLDLEN, 16 .. 2^24 - 1; the last unit at least 16 bytes */
  uint8_t src_sg, dst_sg;
  uint16_t src_sg_cnt, dst_sg_cnt;  /* SG entry counts, 0..1023 */
};

/* Algorithms of the configuration, from CFG2. */
struct jice_algs {
  uint8_t cmac;
  uint8_t xts;
  uint8_t kwrap;
  uint8_t chains;
};

struct jice_ring {
  volatile uint8_t *dr;  /* descriptor ring, 2^dr_log2 x 64 bytes */
  volatile uint8_t *cr;  /* completion ring, 2^cr_log2 x 16 bytes */
  unsigned dr_log2;
  unsigned cr_log2;
  uint16_t prod;         /* next descriptor to fill */
  uint16_t cons;         /* next completion to read */
  uint8_t phase;         /* expected completion phase bit */
};

struct jice_dev {
  volatile uint32_t *base;
  unsigned num_queues;
  unsigned num_ctx;
  struct jice_ring q[JICE_MAX_QUEUES];
};

/* Checks ID and VERSION, reads the configuration, disables the engine and interrupts.
 * JICE_EINVAL for a NULL base, except with JICE_REG_HOOKS. */
int jice_init(struct jice_dev *dev, volatile void *base);

/* Programs queue q's rings (physical addresses, log2 sizes 1..15) and enables it with WRR
 * weight 1..15. dr/cr are the CPU views of the rings; the completion ring is prepared for
 * its first lap, which starts at CR_PROD mod its size. The queue is disabled first and the
 * function waits for Q_STATUS.IDLE, reading Q_STATUS at most JICE_IDLE_POLLS times.
 * JICE_EBUSY (queue left disabled, rings unchanged) when IDLE never reads 1 within that
 * bound, or at once when a flush is running (poll jice_queue_flush_done until JICE_OK
 * first). On a queue used before, descriptors prefetched from the old ring are dropped and fetching
 * resumes at DR_CONS mod the new size: posted work not yet completed is abandoned. */
int jice_ring_setup(struct jice_dev *dev, unsigned q, void *dr, uint64_t dr_phys,
                    unsigned dr_log2, void *cr, uint64_t cr_phys, unsigned cr_log2,
                    unsigned weight);

/* Engine dispatch on/off (CTRL.ENABLE), inline port on/off (CTRL.INLINE_EN). */
void jice_enable(struct jice_dev *dev, int lookaside, int inline_port);

/* Copies the job into the ring and rings the doorbell. JICE_EFULL when the ring is full. */
int jice_desc_post(struct jice_dev *dev, unsigned q, const struct jice_job *job);

/* Takes the next completion of queue q: 1 with *cpl filled, 0 when none is ready. */
int jice_cpl_poll(struct jice_dev *dev, unsigned q, struct jice_cpl *cpl);

/* Reads CFG2: which algorithms the configuration has. */
int jice_algs_get(struct jice_dev *dev, struct jice_algs *algs);
/* The blob length that the attributes need (0 when the mode cannot wrap them or they are
   not allowed). */
uint32_t jice_import_blob_len(uint8_t padded, uint8_t key_size, uint8_t usage, uint8_t xpn);
/* Posts a key import descriptor to queue q; JICE_EINVAL when the attributes or the blob
   length are not allowed, JICE_EFULL when the ring is full. The key never passes here: the
   blob is wrapped under a KEK that the HSM installed. */
int jice_import_post(struct jice_dev *dev, unsigned q, const struct jice_import *imp);

/* Posts an AES-XTS job to queue q; JICE_EINVAL when a field breaks the descriptor rules (a
   length or last data unit below 16 bytes, a reserved data-unit size, an SG flag without
   entries) or the configuration has no XTS (CFG2.XTS_EN), JICE_EFULL when the ring is full.
   The key pair is not passed here: it comes from the HSM over the key-load port (an XTS
   INSTALL carries Key2) or by a key import. */
int jice_xts_post(struct jice_dev *dev, unsigned q, const struct jice_xts_job *job);
/* The tweak value of data unit u of a job: tweak + u modulo 2^128 on the little-endian
   value, as the engine counts. */
void jice_xts_tweak_add(uint8_t out[16], const uint8_t tweak[16], uint32_t u);

/* Interrupt enable mask (IRQ_ENABLE) and acknowledge: reads IRQ_STATUS, clears the bits
 * read, and returns them. */
void jice_irq_enable(struct jice_dev *dev, uint32_t mask);
uint32_t jice_irq_ack(struct jice_dev *dev);

/* Completion coalescing of queue q: count threshold (0 taken as 1) and timer in core
 * cycles (0: none). */
void jice_coalesce(struct jice_dev *dev, unsigned q, uint8_t count, uint32_t timer);

/* Stops queue q and flushes it; JICE_EBUSY while the flush is still running
 * (call jice_queue_flush_done until it returns JICE_OK). */
int jice_queue_stop_flush(struct jice_dev *dev, unsigned q);
int jice_queue_flush_done(struct jice_dev *dev, unsigned q);

/* Pops one PN threshold event: 1 with *ctx filled, 0 when the FIFO is empty. */
int jice_pn_event_pop(struct jice_dev *dev, uint8_t *ctx);

/* Context attribute window. wmask: bits JICE_CTXW_*_BIT selecting the fields written. */
int jice_ctx_attr_read(struct jice_dev *dev, unsigned ctx, struct jice_ctx_attr *attr,
                       struct jice_ctx_info *info);
int jice_ctx_attr_write(struct jice_dev *dev, unsigned ctx, const struct jice_ctx_attr *attr,
                        unsigned wmask);

/* Raises the receive next PN of context ctx to pn if that is higher (CTX_CMD RAISE), with the
 * context's receive frames in flight: next PN never falls, RX_EXH is unchanged, and a context
 * with RX_EXH set keeps its next PN. Returns when the raise has taken effect; *next (may be
 * NULL) gets the next PN after it. The plain jice_ctx_attr_write of the receive next PN is
 * only for a context without receive frames in flight. */
int jice_ctx_rx_pn_raise(struct jice_dev *dev, unsigned ctx, uint64_t pn, uint64_t *next);

/* Key-load port activity as software can see it (STATUS.KEY_BUSY). */
int jice_key_busy(struct jice_dev *dev);

#ifdef __cplusplus
}
#endif

#endif /* JICE_DRV_H */
