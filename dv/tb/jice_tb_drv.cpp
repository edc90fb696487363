// jice_tb_drv.cpp: the shipped C driver (sw/jice_drv.c) run by the top-level bench.
// Function: the driver is compiled here with JICE_REG_HOOKS; each driver call runs as a
//           coroutine on its own stack (ucontext: one thread, deterministic) that stops at
//           every register access in jice_platform_reg_rd/_wr. The SystemVerilog side
//           (jice_drv_host) starts a call with jice_tb_drv_begin, steps it with
//           jice_tb_drv_step (each step returns the next access and takes the read data of
//           the previous one), and performs each access on the APB port. Host memory given
//           to the driver is one region per ring, each with a physical (bus) address and a
//           shadow copy: jice_tb_drv_sync_byte compares host, shadow and the bench memory
//           byte by byte, so that bytes the driver changed go to the memory, bytes the engine
//           changed go to the driver, and a byte changed by both is reported. The register
//           base given to jice_init is an inaccessible page: a register access that bypasses
//           the hooks ends the simulation with a fault instead of passing unseen.
// Latency: none in simulated time; a call's time is that of its APB accesses.
#include <sys/mman.h>
#include <ucontext.h>

#include <cstdint>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#define JICE_REG_HOOKS 1
#include "../../sw/jice_drv.c"

namespace {

// The driver's bound of its wait for IDLE; 0 for a driver without one, whose calls are all
// refused (so that only the tests of the driver fail, not the bench's build).
#ifdef JICE_IDLE_POLLS
const unsigned TB_IDLE_POLLS = JICE_IDLE_POLLS;
#else
const unsigned TB_IDLE_POLLS = 0u;
#endif

// Driver calls of jice_tb_drv_begin.
enum tb_op { OP_INIT = 0, OP_RING_SETUP = 1, OP_ENABLE = 2, OP_DESC_POST = 3, OP_CPL_POLL = 4 };
// Results of jice_tb_drv_step.
enum tb_step { STEP_FAULT = -1, STEP_DONE = 0, STEP_READ = 1, STEP_WRITE = 2 };
// Results of jice_tb_drv_sync_byte.
enum tb_sync { SYNC_SAME = 0, SYNC_TO_MEM = 1, SYNC_TO_HOST = 2, SYNC_BOTH = 3 };

const size_t STACK_BYTES = 1u << 20;
const size_t REG_PAGE = 4096u;

struct tb_region {
  uint64_t phys;
  std::vector<uint8_t> host;
  std::vector<uint8_t> shadow;
};

struct tb_state {
  std::vector<tb_region> regions;
  struct jice_dev dev;
  struct jice_job job;
  struct jice_cpl cpl;
  void *reg_page = nullptr;
  std::vector<char> stack;
  ucontext_t bench_ctx;
  ucontext_t drv_ctx;
  bool running = false;
  bool done = false;
  int op = 0;
  unsigned arg[6] = {0, 0, 0, 0, 0, 0};
  int result = 0;
  int acc_kind = STEP_DONE;
  uint32_t acc_off = 0;
  uint32_t acc_wdata = 0;
  uint32_t acc_rdata = 0;
  std::string fault;
};

tb_state tb;

void *region_ptr(unsigned id) {
  if (id >= tb.regions.size()) {
    return nullptr;
  }
  return tb.regions[id].host.data();
}

uint64_t region_phys(unsigned id) {
  return id < tb.regions.size() ? tb.regions[id].phys : 0u;
}

// The coroutine's body: one driver call with the arguments of jice_tb_drv_begin.
void drv_entry() {
  unsigned *a = tb.arg;
  switch (tb.op) {
    case OP_INIT:
      tb.result = jice_init(&tb.dev, tb.reg_page);
      break;
    case OP_RING_SETUP:
      tb.result = jice_ring_setup(&tb.dev, a[0], region_ptr(a[1]), region_phys(a[1]), a[2],
                                  region_ptr(a[3]), region_phys(a[3]), a[4], a[5]);
      break;
    case OP_ENABLE:
      jice_enable(&tb.dev, static_cast<int>(a[0]), static_cast<int>(a[1]));
      tb.result = JICE_OK;
      break;
    case OP_DESC_POST:
      tb.result = jice_desc_post(&tb.dev, a[0], &tb.job);
      break;
    case OP_CPL_POLL:
      tb.result = jice_cpl_poll(&tb.dev, a[0], &tb.cpl);
      break;
    default:
      tb.fault = "unknown driver call " + std::to_string(tb.op);
      tb.result = JICE_EINVAL;
      break;
  }
  tb.done = true;
  tb.acc_kind = STEP_DONE;
}

// Hands one register access to the bench and waits for the step that performs it.
void drv_access(volatile uint32_t *base, int kind, uint32_t off, uint32_t val) {
  if (static_cast<volatile void *>(base) != tb.reg_page) {
    tb.fault = "register access with a base other than the one given to jice_init";
  }
  tb.acc_kind = kind;
  tb.acc_off = off;
  tb.acc_wdata = val;
  swapcontext(&tb.drv_ctx, &tb.bench_ctx);
}

}  // namespace

// Register hooks of the driver (jice_drv.h, JICE_REG_HOOKS).
uint32_t jice_platform_reg_rd(volatile uint32_t *base, uint32_t off) {
  drv_access(base, STEP_READ, off, 0u);
  return tb.acc_rdata;
}

void jice_platform_reg_wr(volatile uint32_t *base, uint32_t off, uint32_t val) {
  drv_access(base, STEP_WRITE, off, val);
}

// ---------------------------------------------------------------------------------------
// DPI imports of jice_drv_host (dv/env/jice_drv_host.sv)
// ---------------------------------------------------------------------------------------
extern "C" {

// A host memory region of bytes bytes at bus address phys, zero as the shadow; its index.
int jice_tb_drv_region_add(unsigned long long phys, unsigned bytes) {
  tb_region r;
  r.phys = phys;
  r.host.assign(bytes, 0u);
  r.shadow.assign(bytes, 0u);
  tb.regions.push_back(r);
  return static_cast<int>(tb.regions.size()) - 1;
}

// Drops every region (the driver's rings are given up: core reset between cases).
void jice_tb_drv_region_clear() {
  tb.regions.clear();
}

// Byte off of region id against the bench memory's byte mem_b (see tb_sync); *host_b gets
// the host's byte.
int jice_tb_drv_sync_byte(int id, unsigned off, unsigned char mem_b, unsigned char *host_b) {
  tb_region &r = tb.regions.at(static_cast<size_t>(id));
  uint8_t h = r.host.at(off);
  uint8_t s = r.shadow[off];
  int st = SYNC_SAME;
  *host_b = h;
  if (h != s && mem_b != s) {
    st = SYNC_BOTH;
    r.shadow[off] = h;
  } else if (h != s) {
    st = SYNC_TO_MEM;
    r.shadow[off] = h;
  } else if (mem_b != s) {
    st = SYNC_TO_HOST;
    r.host[off] = mem_b;
    r.shadow[off] = mem_b;
  }
  return st;
}

// The host's byte off of region id (what the driver sees).
unsigned char jice_tb_drv_peek(int id, unsigned off) {
  return tb.regions.at(static_cast<size_t>(id)).host.at(off);
}

// The job of the next OP_DESC_POST (struct jice_job of jice_drv.h).
void jice_tb_drv_job(unsigned alg, unsigned ctx, unsigned decrypt, unsigned tag_len,
                     unsigned iv_len, unsigned iv_inline, unsigned aad_sg, unsigned src_sg,
                     unsigned dst_sg, unsigned irq, unsigned aad_cnt, unsigned src_cnt,
                     unsigned dst_cnt, unsigned long long cookie, unsigned aad_len,
                     unsigned pld_len, unsigned long long iv_lo, unsigned long long iv_hi,
                     unsigned long long iv_ptr, unsigned long long aad_ptr,
                     unsigned long long src_ptr, unsigned long long dst_ptr) {
  struct jice_job &j = tb.job;
  std::memset(&j, 0, sizeof(j));
  j.alg = static_cast<uint8_t>(alg);
  j.ctx = static_cast<uint8_t>(ctx);
  j.decrypt = static_cast<uint8_t>(decrypt);
  j.tag_len = static_cast<uint8_t>(tag_len);
  j.iv_len = static_cast<uint8_t>(iv_len);
  j.iv_inline = static_cast<uint8_t>(iv_inline);
  j.aad_sg = static_cast<uint8_t>(aad_sg);
  j.src_sg = static_cast<uint8_t>(src_sg);
  j.dst_sg = static_cast<uint8_t>(dst_sg);
  j.irq = static_cast<uint8_t>(irq);
  j.aad_cnt = static_cast<uint16_t>(aad_cnt);
  j.src_cnt = static_cast<uint16_t>(src_cnt);
  j.dst_cnt = static_cast<uint16_t>(dst_cnt);
  j.cookie = cookie;
  j.aad_len = aad_len;
  j.pld_len = pld_len;
  for (unsigned k = 0; k < 8u; k++) {
    j.iv[k] = static_cast<uint8_t>(iv_lo >> (8u * k));
    j.iv[8u + k] = static_cast<uint8_t>(iv_hi >> (8u * k));
  }
  j.iv_ptr = iv_ptr;
  j.aad_ptr = aad_ptr;
  j.src_ptr = src_ptr;
  j.dst_ptr = dst_ptr;
}

// Starts a driver call (tb_op) with its arguments; 0, or -1 with the reason in
// jice_tb_drv_fault.
int jice_tb_drv_begin(int op, unsigned a0, unsigned a1, unsigned a2, unsigned a3, unsigned a4,
                      unsigned a5) {
  if (tb.running) {
    tb.fault = "a driver call is already running";
    return -1;
  }
  if (TB_IDLE_POLLS == 0u) {
    tb.fault = "the driver defines no JICE_IDLE_POLLS (no bounded wait for IDLE, no hooks)";
    return -1;
  }
  if (tb.reg_page == nullptr) {
    tb.reg_page = mmap(nullptr, REG_PAGE, PROT_NONE, MAP_PRIVATE | MAP_ANONYMOUS, -1, 0);
    if (tb.reg_page == MAP_FAILED) {
      tb.reg_page = nullptr;
      tb.fault = "no page for the register base";
      return -1;
    }
    tb.stack.assign(STACK_BYTES, 0);
  }
  tb.op = op;
  tb.arg[0] = a0;
  tb.arg[1] = a1;
  tb.arg[2] = a2;
  tb.arg[3] = a3;
  tb.arg[4] = a4;
  tb.arg[5] = a5;
  tb.result = 0;
  tb.fault.clear();
  tb.done = false;
  getcontext(&tb.drv_ctx);
  tb.drv_ctx.uc_stack.ss_sp = tb.stack.data();
  tb.drv_ctx.uc_stack.ss_size = tb.stack.size();
  tb.drv_ctx.uc_link = &tb.bench_ctx;
  makecontext(&tb.drv_ctx, drv_entry, 0);
  tb.running = true;
  return 0;
}

// Runs the call to its next register access (tb_step): *off and *wdata give it. rdata is
// the read data of the access returned by the previous step.
int jice_tb_drv_step(unsigned rdata, unsigned *off, unsigned *wdata) {
  if (!tb.running) {
    tb.fault = "step without a driver call";
    return STEP_FAULT;
  }
  tb.acc_rdata = rdata;
  swapcontext(&tb.bench_ctx, &tb.drv_ctx);
  if (tb.done) {
    tb.running = false;
    return STEP_DONE;
  }
  *off = tb.acc_off;
  *wdata = tb.acc_wdata;
  return tb.acc_kind;
}

int jice_tb_drv_result() {
  return tb.result;
}

// A fault of the last call seen by the harness, or "".
const char *jice_tb_drv_fault() {
  return tb.fault.c_str();
}

// The completion record parsed by the last successful OP_CPL_POLL.
void jice_tb_drv_cpl(unsigned long long *cookie, unsigned *status, unsigned *err_phase,
                     unsigned *queue, unsigned *ctx, unsigned *bytes) {
  *cookie = tb.cpl.cookie;
  *status = tb.cpl.status;
  *err_phase = tb.cpl.err_phase;
  *queue = tb.cpl.queue;
  *ctx = tb.cpl.ctx;
  *bytes = tb.cpl.bytes;
}

// The driver's view of queue q's rings (struct jice_ring).
void jice_tb_drv_ring(unsigned q, unsigned *prod, unsigned *cons, unsigned *phase,
                      unsigned *dr_log2, unsigned *cr_log2) {
  const struct jice_ring &r = tb.dev.q[q % JICE_MAX_QUEUES];
  *prod = r.prod;
  *cons = r.cons;
  *phase = r.phase;
  *dr_log2 = r.dr_log2;
  *cr_log2 = r.cr_log2;
}

unsigned jice_tb_drv_idle_polls() {
  return TB_IDLE_POLLS;
}

}  // extern "C"
