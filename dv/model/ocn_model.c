#include "ocn_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* largest sizes, which size the tables */
enum { MAX_NF = 64, MAX_NQ = 1088, MAX_NV = 1024, MAX_NNS = 256, MAX_NTAG = 4096, ADMIN_TAGS = 6 };

/* sizes of the build, set by ocn_model_sizes before ocn_model_init */
static int NF = 64, NIOQ = 1024, NQ = 1088, NV = 1024, NNS = 256, NTAG = 4096;
static int fetch_rd_slots = 32, data_rd_slots = 80;

/* field widths of the port messages */
static int func_w = 6, tag_w = 12, nsidx_w = 8;

static int index_width(int count) {
  int width = 0;
  while ((1 << width) < count) width++;
  return width ? width : 1;
}

#define MDTS_BYTES (2u * 1024u * 1024u)
#define CAP_VALUE 0x0040002014030FFFull
#define VS_VALUE 0x00010400u
#define CC_MASK 0x00FFFFF1u
#define CC_EN 0x1u
#define CC_SHN 0xC000u

/* status codes */
enum {
  SC_INVALID_FIELD = 0x02,
  SC_DATA_XFER = 0x04,
  SC_INTERNAL = 0x06,
  SC_ABORT_REQ = 0x07,
  SC_ABORT_SQDEL = 0x08,
  SC_INVALID_NS = 0x0B,
  SC_PRP_OFFSET = 0x13,
  SC_LBA_RANGE = 0x80
};

enum { XDIR_NONE = 0, XDIR_H2B = 1, XDIR_B2H = 2, XDIR_REQ = 3 };
enum { DIR_H2B = 0, DIR_B2H = 1 };
enum { XD_OK = 0, XD_ERROR = 1, XD_REJECT = 2, XD_ABORT = 3 };
enum { CR_OK = 0, CR_INVALID = 1, CR_BUSY = 2, CR_ABORTED = 3, CR_NOT_FOUND = 4 };

enum {
  EVT_SQ_DB = 0,
  EVT_CQ_DB = 1,
  EVT_CC_CHANGE = 2,
  EVT_STRAY = 3,
  EVT_MSIX_ERR = 4,
  EVT_FATAL = 5,
  EVT_RESET_DONE = 6
};

enum {
  OP_SQ_CREATE = 0,
  OP_CQ_CREATE,
  OP_SQ_DELETE,
  OP_CQ_DELETE,
  OP_FUNC_RES,
  OP_TAG_PART,
  OP_FETCH_WEIGHT,
  OP_DMA_WEIGHT,
  OP_ARB,
  OP_FETCH_LIMIT,
  OP_NS_FORMAT,
  OP_NS_ATTACH,
  OP_OPCODE_ATTR,
  OP_VEC_COAL,
  OP_ABORT,
  OP_FLR,
  OP_SHN_STATUS,
  OP_EVT_REARM,
  OP_HOST_LIMITS,
  OP_TICK,
  OP_ADMIN_CREATE
};

/* event arming */
enum { ARM_ON = 0, ARM_OFF, ARM_REARMING, ARM_UNKNOWN };

static unsigned mk_status(unsigned sct, unsigned sc) { return (sc || sct ? 0x4000u : 0u) | (sct << 8) | sc; }

/* errors */

#define MAX_ERRORS 32
static char error_text[MAX_ERRORS][400];
static int error_count;
static int verbose;

static void fail(long long cycle, const char *fmt, ...) {
  va_list args;
  if (error_count < MAX_ERRORS) {
    int n = snprintf(error_text[error_count], sizeof error_text[0], "cycle %lld: ", cycle);
    va_start(args, fmt);
    vsnprintf(error_text[error_count] + n, sizeof error_text[0] - (size_t)n, fmt, args);
    va_end(args);
    if (verbose) printf("model error: %s\n", error_text[error_count]);
  }
  error_count++;
}

static void note(long long cycle, const char *fmt, ...) {
  va_list args;
  if (!verbose) return;
  printf("model %lld: ", cycle);
  va_start(args, fmt);
  vprintf(fmt, args);
  va_end(args);
  printf("\n");
}

void ocn_model_set_verbose(int level) { verbose = level; }
int ocn_model_error_count(void) { return error_count; }
const char *ocn_model_error(int index) {
  if (index < 0 || index >= error_count || index >= MAX_ERRORS) return "";
  return error_text[index];
}
void ocn_model_fail(const char *message) { fail(-1, "%s", message); }
void ocn_model_clear_errors(void) { error_count = 0; }

/* bit fields of packed messages */

static uint64_t bits(const uint32_t *w, int lo, int width) {
  uint64_t v = 0;
  int i;
  for (i = 0; i < width; i++) {
    int b = lo + i;
    if ((w[b >> 5] >> (b & 31)) & 1u) v |= 1ull << i;
  }
  return v;
}

static void sqe_bytes(const uint32_t *w, uint8_t *sqe) {
  int k;
  for (k = 0; k < 64; k++) sqe[k] = (uint8_t)(w[k >> 2] >> ((k & 3) * 8));
}

static uint32_t le32(const uint8_t *p) {
  return (uint32_t)p[0] | ((uint32_t)p[1] << 8) | ((uint32_t)p[2] << 16) | ((uint32_t)p[3] << 24);
}

static uint64_t le64(const uint8_t *p) { return (uint64_t)le32(p) | ((uint64_t)le32(p + 4) << 32); }

/* sparse memory images */

enum { BF_DEF = 1, BF_DUT = 2, BF_WRITTEN = 4, BF_DC = 8, BF_SEEN = 16 };

#define PAGE_BITS 12
#define PAGE_SIZE (1u << PAGE_BITS)
#define NBUCKET 4096

typedef struct page {
  uint64_t key;
  struct page *next;
  uint8_t data[PAGE_SIZE];
  uint8_t flag[PAGE_SIZE];
  int32_t owner[PAGE_SIZE];
} page_t;

typedef struct {
  page_t *bucket[NBUCKET];
} image_t;

static image_t host_img;
static image_t buf_img;

static page_t *img_page(image_t *img, uint64_t addr, int create) {
  uint64_t key = addr >> PAGE_BITS;
  unsigned h = (unsigned)((key * 0x9E3779B97F4A7C15ull) >> 52) & (NBUCKET - 1);
  page_t *p;
  for (p = img->bucket[h]; p; p = p->next)
    if (p->key == key) return p;
  if (!create) return NULL;
  p = (page_t *)calloc(1, sizeof(page_t));
  if (!p) {
    fprintf(stderr, "model: out of memory\n");
    exit(1);
  }
  p->key = key;
  memset(p->owner, 0xFF, sizeof p->owner);
  p->next = img->bucket[h];
  img->bucket[h] = p;
  return p;
}

static void img_clear(image_t *img) {
  int h;
  for (h = 0; h < NBUCKET; h++) {
    page_t *p = img->bucket[h];
    while (p) {
      page_t *n = p->next;
      free(p);
      p = n;
    }
    img->bucket[h] = NULL;
  }
}

static uint8_t img_get(image_t *img, uint64_t addr) {
  page_t *p = img_page(img, addr, 0);
  return p ? p->data[addr & (PAGE_SIZE - 1)] : 0;
}

static uint64_t img_get64(image_t *img, uint64_t addr) {
  uint8_t b[8];
  int i;
  for (i = 0; i < 8; i++) b[i] = img_get(img, addr + (uint64_t)i);
  return le64(b);
}

static void img_sw_write(image_t *img, uint64_t addr, uint8_t value) {
  page_t *p = img_page(img, addr, 1);
  unsigned o = (unsigned)(addr & (PAGE_SIZE - 1));
  p->data[o] = value;
  p->flag[o] = BF_DEF;
  p->owner[o] = -1;
}

static void img_expect(image_t *img, uint64_t addr, uint8_t value, int owner) {
  page_t *p = img_page(img, addr, 1);
  unsigned o = (unsigned)(addr & (PAGE_SIZE - 1));
  p->data[o] = value;
  p->flag[o] = BF_DEF | BF_DUT;
  p->owner[o] = owner;
}

static void img_dont_care(image_t *img, uint64_t addr) {
  page_t *p = img_page(img, addr, 1);
  unsigned o = (unsigned)(addr & (PAGE_SIZE - 1));
  p->flag[o] = (uint8_t)((p->flag[o] & ~BF_DUT) | BF_DC);
  p->owner[o] = -1;
}

/* a failing transfer gives up its bytes, and writes of their earlier owners no longer count */
static void img_give_up(image_t *img, uint64_t addr) {
  page_t *p = img_page(img, addr, 1);
  unsigned o = (unsigned)(addr & (PAGE_SIZE - 1));
  p->flag[o] = (uint8_t)((p->flag[o] & ~(BF_DUT | BF_WRITTEN)) | BF_DC);
  p->owner[o] = -1;
}

/* injected error ranges */

typedef struct {
  uint64_t addr, length;
  int on_read, on_write;
} erange_t;

#define MAX_ERANGE 256
static erange_t host_err[MAX_ERANGE];
static int host_nerr;
static erange_t buf_err[MAX_ERANGE];
static int buf_nerr;

static int in_erange(const erange_t *r, int n, uint64_t addr, uint64_t length, int write) {
  int i;
  for (i = 0; i < n; i++) {
    if (write ? !r[i].on_write : !r[i].on_read) continue;
    if (addr < r[i].addr + r[i].length && r[i].addr < addr + length) return 1;
  }
  return 0;
}

/* reads of the host run in 32-byte beats, so an error range poisons every byte sharing a beat with it */
static int host_rd_err(uint64_t addr, uint64_t length) {
  uint64_t lo = addr & ~31ull;
  uint64_t hi = (addr + length + 31) & ~31ull;
  return in_erange(host_err, host_nerr, lo, hi - lo, 0);
}

int ocn_model_host_read_fails(long long addr, long long length) { return host_rd_err((uint64_t)addr, (uint64_t)length); }

/* state */

typedef struct {
  uint32_t cc, aqa;
  uint64_t asq, acq;
  int rdy, rdy_pending, cfs, cfs_pending, shst;
  uint32_t enable_cc;
  int crst, flr;
  int fetch_dead;
  long long drain_start;
  int late_writes, late_reads;
  unsigned qbase, qcount, vbase, vcount;
  unsigned mps;
  int flush_adm, flush_be;
  int msix_en, func_mask;
  unsigned tag_reserved, tag_cap;
  int tag_cap_set;
  int evt_state[8];
  int evt_has_kept[8];
  uint32_t evt_kept[8];
  int evt_seen[8];
  /* the last event dropped while disarmed, and whether a rearm came close behind it */
  int evt_dropped[8], evt_late[8];
  long long evt_drop_cycle[8];
  uint32_t evt_drop_info[8];
} fn_t;

typedef struct {
  int exists, deleting;
  uint64_t base;
  unsigned size;
  int cq, func;
  unsigned qid;
  unsigned tail;
  uint64_t posted, fetched, last_sqhd;
  int disp_head, disp_tail;
} sq_t;

typedef struct {
  int exists, admin;
  uint64_t base;
  unsigned size, vector;
  int ien, func;
  unsigned qid, tail, head;
  int phase;
  int first_cmd;
  unsigned peak;
} cq_t;

/* a firing, and the latest AW its MSI-X write may have unless the host port
   holds writes off between from and that AW (due -1 leaves it unbounded) */
typedef struct {
  long long cycle, from, due;
} fire_t;

typedef struct {
  uint32_t addr_lo, addr_hi, data;
  int mask, pending;
  unsigned thr, time;
  int coal_off, approx;
  unsigned count;
  fire_t *fires;
  int nfires, capfires, sent;
  int timing;
  long long t_start, t_lo, t_hi;
  /* firings decided before a mask whose writes may still go out, the last
     cycle at which such a write may first be offered, and the last at which
     a PBA read may still find the bit clear */
  int mask_owed, level_was_masked;
  long long mask_issue, mask_limit;
  /* the cycle a level masked the vector and the host AW count before it,
     and whether an unmask since then owes a write if any of mask_owed was
     withdrawn, due by mask_due */
  int mask_level, mask_then_pba, mask_func, mask_held_after;
  long long mask_level_cycle, mask_unmasked, mask_due;
  int mask_level_base;
} vec_t;

typedef struct {
  int live, func, sq, cq;
  unsigned sqid, pos, cid;
  uint64_t upos;
  uint8_t sqe[64];
  int admin, psdt;
  int hw_status;
  int xdir, lba, pi_en;
  ocn_pi_t pi;
  unsigned nsidx;
  uint32_t host_len;
  int len_known, dir_fixed, dir;
  int dispatched, tag, source;
  int cpl;
  uint32_t dw0, dw1;
  unsigned status;
  long long cpl_seq;
  int held;
  int xfer_err;
  int xfer_active;
  long long pending_b, acked, expected_bytes, last_b_cycle;
  int cqe_seen, released;
  int optional, alt_status, discard;
  int abortable, abort_ctl, must_abort;
  int next_disp, next_cq;
  int in_disp;
  int fetch_seen;
  /* cycle of the last R beat of the SQE's read, or -1 */
  long long sqe_arrival;
} cmd_t;

typedef struct {
  int used, source;
  unsigned tag;
  int codes;
  unsigned status;
  int status_any;
  int cmd, dir;
  ocn_seg_t *segs;
  int nsegs;
  uint32_t buf_addr, length;
} done_t;

typedef struct {
  int used, etype, func;
  uint32_t info;
  int required;
} evx_t;

typedef struct {
  int used, op, func;
  unsigned index;
  int rc_mask;
  uint64_t arg0, arg1;
  int sq, target;
  /* the request's acceptance, and for an abort whether other aborts were unanswered then */
  long long cycle;
  int behind;
} ctlx_t;

enum { BK_DATA = 1, BK_CQE, BK_MSIX, BK_BAD };

typedef struct {
  int used, seq, kind, cmd, cq, gv, func;
  long long bytes, aw_cycle;
  uint64_t addr;
  int nbeats, b_resp;
} burst_t;

#define NBURST 4096

static int cfg_sgl, cfg_pi, cfg_virt;
static fn_t fns[MAX_NF];
static sq_t sqs[MAX_NQ];
static cq_t cqs[MAX_NQ];
static vec_t vecs[MAX_NV];
static struct {
  int valid;
  uint64_t nsze;
  int blk4k, pi_type, pi_ext;
} nss[MAX_NNS];
static uint8_t attached[MAX_NF][MAX_NNS];
static struct {
  int xdir, lba, pi, bcast;
} opattr[256];
static int tag_cmd[MAX_NTAG];
static long long cpl_seq_next[2];
/* cycles per coalescing tick */
static long long tick_cycles = 53300;

static cmd_t *cmds;
static int ncmds, capcmds;
static done_t *dones;
static int ndones, capdones;
static evx_t *evxs;
static int nevxs, capevxs;
static ctlx_t *ctlxs;
static int nctlxs, capctlxs;
static burst_t host_bursts[NBURST];
static burst_t buf_bursts[NBURST];

/* SQE reads from their AR handshake to their last R beat */
#define NSQE_READS 128
static struct {
  int used, q, func;
  uint64_t addr, first;
  unsigned count;
  long long seq;
} sqe_reads[NSQE_READS];
static long long sqe_read_seq;

static void *grow(void *p, int *cap, int need, size_t size) {
  if (need <= *cap) return p;
  {
    int n = *cap ? *cap * 2 : 64;
    while (n < need) n *= 2;
    p = realloc(p, (size_t)n * size);
    if (!p) {
      fprintf(stderr, "model: out of memory\n");
      exit(1);
    }
    memset((char *)p + (size_t)*cap * size, 0, (size_t)(n - *cap) * size);
    *cap = n;
  }
  return p;
}

/* settings at hardware reset */

static void set_opattr(int op, int xdir, int lba, int pi, int bcast) {
  opattr[op].xdir = xdir;
  opattr[op].lba = lba;
  opattr[op].pi = pi;
  opattr[op].bcast = bcast;
}

static void vec_reset(vec_t *v, int keep_table) {
  free(v->fires);
  if (!keep_table) {
    v->addr_lo = v->addr_hi = v->data = 0;
    v->mask = 1;
  }
  v->pending = 0;
  v->thr = v->time = 0;
  v->coal_off = v->approx = 0;
  v->count = 0;
  v->fires = NULL;
  v->nfires = v->capfires = v->sent = 0;
  v->mask_owed = 0;
  v->mask_level = v->mask_then_pba = 0;
}

static void wport_reset(void);

/* A function's window at the start of its latest controller reset or FLR
   and right before its end, kept for the reads taken before each. */
#define WINDOW_WORDS 8192
typedef struct {
  long long taken, answered;
  uint64_t *start, *start_dc, *end, *end_dc;
} reset_view_t;
static reset_view_t reset_views[MAX_NF];
static void reset_view_start(long long cycle, int f);
static void reset_view_end(long long cycle, int f);

static void state_reset(void) {
  int f, q, i;
  wport_reset();
  memset(fns, 0, sizeof fns);
  for (f = 0; f < MAX_NF; f++) reset_views[f].taken = -1;
  for (f = 0; f < NF; f++) {
    fns[f].msix_en = 0;
    fns[f].func_mask = 0;
    for (i = 0; i < 8; i++) fns[f].evt_state[i] = ARM_ON;
  }
  fns[0].qcount = (unsigned)NIOQ;
  fns[0].vcount = (unsigned)NV;
  memset(sqs, 0, sizeof sqs);
  memset(cqs, 0, sizeof cqs);
  for (q = 0; q < NQ; q++) {
    sqs[q].disp_head = sqs[q].disp_tail = -1;
    cqs[q].first_cmd = -1;
  }
  for (i = 0; i < NV; i++) vec_reset(&vecs[i], 0);
  memset(nss, 0, sizeof nss);
  memset(attached, 0, sizeof attached);
  for (i = 0; i < 256; i++) set_opattr(i, XDIR_REQ, 0, 0, 0);
  set_opattr(0x00, XDIR_NONE, 0, 0, 1);
  set_opattr(0x01, XDIR_H2B, 1, 1, 0);
  set_opattr(0x02, XDIR_B2H, 1, 1, 0);
  set_opattr(0x04, XDIR_NONE, 1, 0, 0);
  set_opattr(0x05, XDIR_H2B, 1, 1, 0);
  set_opattr(0x08, XDIR_NONE, 1, 0, 0);
  set_opattr(0x09, XDIR_H2B, 0, 0, 1);
  set_opattr(0x0D, XDIR_H2B, 0, 0, 0);
  set_opattr(0x0E, XDIR_B2H, 0, 0, 0);
  set_opattr(0x11, XDIR_H2B, 0, 0, 0);
  set_opattr(0x15, XDIR_H2B, 0, 0, 0);
  for (i = 0; i < NTAG; i++) tag_cmd[i] = -1;
  tick_cycles = 53300;
  cpl_seq_next[0] = cpl_seq_next[1] = 0;
  for (i = 0; i < capdones; i++) {
    free(dones[i].segs);
    dones[i].segs = NULL;
  }
  ncmds = ndones = nevxs = nctlxs = 0;
  memset(host_bursts, 0, sizeof host_bursts);
  memset(buf_bursts, 0, sizeof buf_bursts);
  memset(sqe_reads, 0, sizeof sqe_reads);
}

void ocn_model_sizes(int num_func, int num_ioq, int num_vec, int num_ns, int num_tag, int fetch_slots,
                     int data_slots) {
  NF = num_func;
  NIOQ = num_ioq;
  NQ = num_ioq + num_func;
  NV = num_vec;
  NNS = num_ns;
  NTAG = num_tag;
  fetch_rd_slots = fetch_slots;
  data_rd_slots = data_slots;
  func_w = index_width(num_func);
  tag_w = index_width(num_tag);
  nsidx_w = index_width(num_ns);
}

void ocn_model_init(int sgl_en, int pi_en, int virt_en) {
  cfg_sgl = sgl_en;
  cfg_pi = pi_en;
  cfg_virt = virt_en;
  error_count = 0;
  img_clear(&host_img);
  img_clear(&buf_img);
  host_nerr = buf_nerr = 0;
  state_reset();
}

/* bytes the block was still expected to write may or may not have landed */
static void img_forget_pending(image_t *img) {
  int h;
  unsigned o;
  for (h = 0; h < NBUCKET; h++) {
    page_t *p;
    for (p = img->bucket[h]; p; p = p->next)
      for (o = 0; o < PAGE_SIZE; o++)
        if ((p->flag[o] & BF_DUT) && !(p->flag[o] & BF_WRITTEN)) {
          p->flag[o] = (uint8_t)((p->flag[o] & ~BF_DUT) | BF_DC);
          p->owner[o] = -1;
        } else {
          p->flag[o] &= (uint8_t)~BF_DUT;
          p->owner[o] = -1;
        }
  }
}

void ocn_model_hw_reset(long long cycle) {
  int f;
  int msix_en[MAX_NF], func_mask[MAX_NF];
  note(cycle, "hardware reset");
  for (f = 0; f < NF; f++) {
    msix_en[f] = fns[f].msix_en;
    func_mask[f] = fns[f].func_mask;
  }
  img_forget_pending(&host_img);
  img_forget_pending(&buf_img);
  state_reset();
  for (f = 0; f < NF; f++) {
    fns[f].msix_en = msix_en[f];
    fns[f].func_mask = func_mask[f];
  }
}

/* memories */

void ocn_model_host_sw_write(long long addr, int value) { img_sw_write(&host_img, (uint64_t)addr, (uint8_t)value); }
void ocn_model_buf_sw_write(long long addr, int value) { img_sw_write(&buf_img, (uint64_t)addr, (uint8_t)value); }
int ocn_model_host_peek(long long addr) { return img_get(&host_img, (uint64_t)addr); }
int ocn_model_buf_peek(long long addr) { return img_get(&buf_img, (uint64_t)addr); }

void ocn_model_host_error_range(long long addr, long long length, int on_read, int on_write) {
  if (host_nerr < MAX_ERANGE) {
    host_err[host_nerr].addr = (uint64_t)addr;
    host_err[host_nerr].length = (uint64_t)length;
    host_err[host_nerr].on_read = on_read;
    host_err[host_nerr].on_write = on_write;
    host_nerr++;
  }
}

void ocn_model_buf_error_range(long long addr, long long length, int on_read, int on_write) {
  if (buf_nerr < MAX_ERANGE) {
    buf_err[buf_nerr].addr = (uint64_t)addr;
    buf_err[buf_nerr].length = (uint64_t)length;
    buf_err[buf_nerr].on_read = on_read;
    buf_err[buf_nerr].on_write = on_write;
    buf_nerr++;
  }
}

static void final_byte(image_t *img, const char *name, uint64_t addr, int value) {
  page_t *p = img_page(img, addr, 0);
  unsigned o = (unsigned)(addr & (PAGE_SIZE - 1));
  if (!p || !(p->flag[o] & (BF_DEF | BF_DC))) {
    if (value != 0) fail(-1, "%s byte 0x%llx holds 0x%02x, never written by software or expected", name,
                         (unsigned long long)addr, value);
    return;
  }
  p->flag[o] |= BF_SEEN;
  if (p->flag[o] & BF_DC) return;
  if (p->data[o] != (uint8_t)value)
    fail(-1, "%s byte 0x%llx holds 0x%02x, expected 0x%02x", name, (unsigned long long)addr, value, p->data[o]);
}

void ocn_model_host_final_byte(long long addr, int value) { final_byte(&host_img, "host", (uint64_t)addr, value); }
void ocn_model_buf_final_byte(long long addr, int value) { final_byte(&buf_img, "buffer", (uint64_t)addr, value); }

/* events */

static void expect_event(int etype, int func, uint32_t info, int required) {
  int i;
  for (i = 0; i < nevxs; i++)
    if (!evxs[i].used) break;
  if (i == nevxs) {
    evxs = (evx_t *)grow(evxs, &capevxs, nevxs + 1, sizeof(evx_t));
    nevxs++;
  }
  evxs[i].used = 1;
  evxs[i].etype = etype;
  evxs[i].func = func;
  evxs[i].info = info;
  evxs[i].required = required;
}

static int kept_type(int etype) { return etype == EVT_CC_CHANGE || etype == EVT_RESET_DONE; }

/* an event is raised inside the block up to this many cycles after the port
   handshake that the model sees for it */
#define EVENT_RAISE_CYCLES 8

static void raise_event(long long cycle, int etype, int func, uint32_t info) {
  fn_t *fn = &fns[func];
  note(cycle, "event type %d func %d info 0x%x", etype, func, info);
  switch (fn->evt_state[etype]) {
    case ARM_ON:
      expect_event(etype, func, info, 1);
      fn->evt_state[etype] = ARM_OFF;
      break;
    case ARM_OFF:
      if (kept_type(etype)) {
        fn->evt_has_kept[etype] = 1;
        fn->evt_kept[etype] = info;
      } else {
        fn->evt_dropped[etype] = 1;
        fn->evt_drop_cycle[etype] = cycle;
        fn->evt_drop_info[etype] = info;
      }
      break;
    default:
      /* between a rearm request and its response the outcome is free */
      if (kept_type(etype)) {
        expect_event(etype, func, info, 1);
        fn->evt_state[etype] = ARM_OFF;
      } else {
        expect_event(etype, func, info, 0);
        fn->evt_state[etype] = ARM_UNKNOWN;
      }
      break;
  }
}

/* host write port hold-off */

/* MSI-X bounds lapse over an interval with a cycle that has this many host
   writes outstanding, or this many MSI-X writes */
#define HOLD_WRITES 60
#define HOLD_MSIX_WRITES 11

enum { WK_DATA, WK_CQE, WK_MSIX, WK_KINDS };

typedef struct {
  int used, seq, beats, nbeats, kind, b_seen, aw_index;
  long long offered, idle_before;
} wport_t;

/* cycles of the latest host AW handshakes, by their count, and the last
   cycle in which o_host_awvalid was low */
#define AW_RING 64
static long long aw_ring[AW_RING];
static int aw_total;
static long long aw_idle_last;

static wport_t wport[NBURST];
static int wport_order[WK_KINDS][NBURST];
static int wport_head[WK_KINDS], wport_tail[WK_KINDS];
static int writes_owing_w, writes_out, msix_out;
/* the run of cycles in which o_host_awvalid waited for i_host_awready */
static long long aw_stall_first = -1, aw_stall_last = -1;
static long long *hold_lo, *hold_hi;
static int nholds, capholds_lo, capholds_hi;

static void wport_reset(void) {
  memset(wport, 0, sizeof wport);
  memset(wport_head, 0, sizeof wport_head);
  memset(wport_tail, 0, sizeof wport_tail);
  writes_owing_w = writes_out = msix_out = 0;
  aw_stall_first = aw_stall_last = -1;
  aw_total = 0;
  aw_idle_last = -1;
  nholds = 0;
}

static void hold_mark(long long cycle) {
  if (nholds > 0 && hold_hi[nholds - 1] >= cycle - 1) {
    if (cycle > hold_hi[nholds - 1]) hold_hi[nholds - 1] = cycle;
    return;
  }
  hold_lo = (long long *)grow(hold_lo, &capholds_lo, nholds + 1, sizeof(long long));
  hold_hi = (long long *)grow(hold_hi, &capholds_hi, nholds + 1, sizeof(long long));
  hold_lo[nholds] = hold_hi[nholds] = cycle;
  nholds++;
}

/* the last cycle before to that held writes off, or -1 */
static long long write_hold_last(long long to) {
  int lo = 0, hi = nholds - 1, last = -1;
  while (lo <= hi) {
    int mid = (lo + hi) / 2;
    if (hold_lo[mid] < to) {
      last = mid;
      lo = mid + 1;
    } else {
      hi = mid - 1;
    }
  }
  if (last < 0) return -1;
  return hold_hi[last] < to ? hold_hi[last] : to - 1;
}

static int write_hold_within(long long from, long long to) { return write_hold_last(to) >= from; }

void ocn_model_host_aw(long long cycle, int seq, int beats) {
  wport_t *w = &wport[seq & (NBURST - 1)];
  memset(w, 0, sizeof *w);
  w->used = 1;
  w->seq = seq;
  w->beats = beats;
  w->kind = -1;
  w->offered = aw_stall_last == cycle - 1 ? aw_stall_first : cycle;
  w->aw_index = aw_total;
  w->idle_before = aw_idle_last;
  aw_ring[aw_total % AW_RING] = cycle;
  aw_total++;
  writes_owing_w++;
  writes_out++;
}

static void wport_beat(int seq, int kind, int last) {
  wport_t *w = &wport[seq & (NBURST - 1)];
  if (!w->used || w->seq != seq || w->nbeats == w->beats) return;
  if (w->kind < 0) {
    w->kind = kind == BK_CQE ? WK_CQE : kind == BK_MSIX ? WK_MSIX : WK_DATA;
    wport_order[w->kind][wport_tail[w->kind]++ & (NBURST - 1)] = seq;
    if (w->kind == WK_MSIX) msix_out++;
  }
  w->nbeats++;
  if (last) w->nbeats = w->beats;
  if (w->nbeats == w->beats) writes_owing_w--;
}

static void cqe_b_taken(long long cycle, int seq);

/* A write slot is freed once this write and every earlier one of its kind
   have their B, and CQE responses are taken in that order too. Returns 0
   for a write that the port does not track. */
static int wport_b(long long cycle, int seq) {
  wport_t *w = &wport[seq & (NBURST - 1)];
  int k;
  if (!w->used || w->seq != seq || w->kind < 0) return 0;
  w->b_seen = 1;
  k = w->kind;
  while (wport_head[k] != wport_tail[k]) {
    wport_t *head = &wport[wport_order[k][wport_head[k] & (NBURST - 1)] & (NBURST - 1)];
    if (!head->b_seen) break;
    head->used = 0;
    wport_head[k]++;
    writes_out--;
    if (k == WK_MSIX) msix_out--;
    if (k == WK_CQE) cqe_b_taken(cycle, head->seq);
  }
  return 1;
}

/* called once per cycle after its handshakes */
void ocn_model_host_cycle(long long cycle, int aw_stall) {
  if (!aw_stall && (aw_total == 0 || aw_ring[(aw_total - 1) % AW_RING] != cycle)) aw_idle_last = cycle;
  if (aw_stall) {
    if (aw_stall_last != cycle - 1) aw_stall_first = cycle;
    aw_stall_last = cycle;
  }
  if (aw_stall || writes_owing_w > 0 || writes_out >= HOLD_WRITES || msix_out >= HOLD_MSIX_WRITES)
    hold_mark(cycle);
}

/* interrupts */

static int vec_masked(int func, int gv) {
  return vecs[gv].mask || fns[func].func_mask || !fns[func].msix_en;
}

/* the sweep bound on a timer's lateness, and on an unmask by the configuration levels */
#define SWEEP_CYCLES 2048
/* from a firing to the AW of its MSI-X write */
#define FIRE_SLACK 64

static void vec_fire_due(long long cycle, int func, int gv, long long from, long long due) {
  vec_t *v = &vecs[gv];
  if (vec_masked(func, gv)) {
    v->pending = 1;
    return;
  }
  v->fires = (fire_t *)grow(v->fires, &v->capfires, v->nfires + 1, sizeof(fire_t));
  v->fires[v->nfires].cycle = cycle;
  v->fires[v->nfires].from = from;
  v->fires[v->nfires].due = due;
  v->nfires++;
}

/* only a timer firing and an unmask by the configuration levels have a stated bound to the AW */
static void vec_fire(long long cycle, int func, int gv) { vec_fire_due(cycle, func, gv, cycle, -1); }

/* A write decided before its vector is masked by a table write is issued
   only when it was offered on the host port within this many cycles of the
   write's handshake, and sets the PBA bit otherwise. */
#define MASK_WINDOW 16
/* Under a level mask only the writes in the AW register and the skid buffer
   behind it as the block first samples the level may still go out, which
   are the first LEVEL_MASK_HELD host AW handshakes after that cycle. The PBA
   bit waits until the interrupt unit next handles the vector. */
#define LEVEL_MASK_HELD 2
#define LEVEL_MASK_PBA (SWEEP_CYCLES + MASK_WINDOW)

static void vec_mask_take(long long cycle, int gv, long long issue, long long window, int level) {
  vec_t *v = &vecs[gv];
  v->mask_then_pba = 0;
  if (v->nfires <= v->sent) return;
  if (v->mask_owed == 0) v->mask_level = 0;
  if (v->mask_owed == 0 || cycle + issue > v->mask_issue) v->mask_issue = cycle + issue;
  if (v->mask_owed == 0 || cycle + window > v->mask_limit) v->mask_limit = cycle + window;
  if (level) {
    v->mask_level = 1;
    v->mask_level_cycle = cycle;
    v->mask_level_base = aw_total;
  }
  v->mask_owed += v->nfires - v->sent;
  v->nfires = v->sent;
}

/* host AW handshakes after the cycle of the level mask, up to the given count */
static int level_aws_after(const vec_t *v, int upto) {
  int first = v->mask_level_base;
  if (first < aw_total && first + AW_RING > aw_total && aw_ring[first % AW_RING] <= v->mask_level_cycle) first++;
  return upto > first ? upto - first : 0;
}

/* A write may have been in the AW register or its skid buffer at the mask
   until two AW handshakes or a cycle with o_host_awvalid low follow it. */
static int level_held(const vec_t *v, int aw_index, long long idle_before, long long aw_cycle) {
  if (!v->mask_level) return 0;
  if (aw_cycle <= v->mask_level_cycle) return 1;
  return idle_before <= v->mask_level_cycle && level_aws_after(v, aw_index) < LEVEL_MASK_HELD;
}

static int level_open(const vec_t *v) {
  return v->mask_level && aw_idle_last <= v->mask_level_cycle && level_aws_after(v, aw_total) < LEVEL_MASK_HELD;
}

/* a write offered by the limit may still be waiting at the port or for its first W beat */
static int mask_open(long long cycle, const vec_t *v) {
  int i;
  if (cycle <= v->mask_limit) return 1;
  if (level_open(v)) return 1;
  if (v->mask_level && write_hold_within(v->mask_level_cycle, cycle)) return 1;
  if (aw_stall_last >= cycle - 1 && aw_stall_first <= v->mask_limit) return 1;
  for (i = 0; i < NBURST; i++)
    if (wport[i].used && wport[i].kind < 0 && wport[i].offered <= v->mask_limit) return 1;
  return 0;
}

static void vec_fire_due(long long cycle, int func, int gv, long long from, long long due);

/* Writes withdrawn by the mask set the PBA bit. After an unmask that found
   the held writes still open, a withdrawn write owes the one write for the
   bit from the cycle of that unmask. A held write seen after the unmask may
   have been that write, so the count is then left open. */
static void vec_mask_settle(long long cycle, int gv, int force) {
  vec_t *v = &vecs[gv];
  if (v->mask_then_pba) {
    if (!force && v->mask_owed && level_open(v)) return;
    v->mask_then_pba = 0;
    if (v->mask_owed == 0) return;
    v->mask_owed = 0;
    if (v->mask_held_after > 0) {
      v->approx = 1;
      return;
    }
    vec_fire_due(v->mask_unmasked, v->mask_func, gv, v->mask_unmasked, v->mask_due);
    return;
  }
  if (v->mask_owed == 0 || (!force && mask_open(cycle, v))) return;
  v->mask_owed = 0;
  v->pending = 1;
}

/* PBA bits of word 0 that a mask has left open */
static uint64_t mask_unknown(long long cycle, int f) {
  uint64_t unknown = 0;
  unsigned i;
  for (i = 0; i < fns[f].vcount && fns[f].vbase + i < NV && i < 64; i++) {
    vec_mask_settle(cycle, (int)(fns[f].vbase + i), 0);
    if (vecs[fns[f].vbase + i].mask_owed) unknown |= 1ull << i;
  }
  return unknown;
}

/* An unmask while a held write may still leave the host port decides the
   write for the PBA bit once the held writes are known. */
static void vec_unmask_check(long long cycle, int func, int gv, long long delay) {
  vec_t *v = &vecs[gv];
  if (vec_masked(func, gv)) return;
  if (v->mask_owed && !v->pending && level_open(v)) {
    v->mask_then_pba = 1;
    v->mask_held_after = 0;
    v->mask_func = func;
    v->mask_unmasked = cycle;
    v->mask_due = delay ? cycle + delay + FIRE_SLACK : -1;
    return;
  }
  if (v->mask_owed) vec_mask_settle(cycle, gv, 1);
  if (v->pending) {
    v->pending = 0;
    vec_fire_due(cycle, func, gv, cycle, delay ? cycle + delay + FIRE_SLACK : -1);
  }
}

static void timer_fired(long long cycle, int func, int gv) {
  vec_t *v = &vecs[gv];
  v->count = 0;
  v->timing = 0;
  vec_fire_due(cycle, func, gv, v->t_start, v->t_hi + FIRE_SLACK);
}

/* A timer past its latest expiry has fired, unless the host port held writes
   off since its first CQE, when it may still be running. */
static int timer_expired(const vec_t *v, long long cycle) {
  return cycle > v->t_hi && !write_hold_within(v->t_start, cycle);
}

/* timers past their latest expiry have fired, and a bit whose timer is inside its window is unknown */
static uint64_t timers_due(long long cycle, int f) {
  uint64_t unknown = 0;
  unsigned i;
  for (i = 0; i < fns[f].vcount && fns[f].vbase + i < NV; i++) {
    vec_t *v = &vecs[fns[f].vbase + i];
    if (!v->timing || v->approx) continue;
    if (timer_expired(v, cycle))
      timer_fired(v->t_lo, f, (int)(fns[f].vbase + i));
    else if (cycle >= v->t_lo && i < 64)
      unknown |= 1ull << i;
  }
  return unknown;
}

/* a setting change of the vector between its request and its response */
static int coal_change_open(int f, unsigned local) {
  int i;
  for (i = 0; i < nctlxs; i++)
    if (ctlxs[i].used && ctlxs[i].op == OP_VEC_COAL && ctlxs[i].func == f && ctlxs[i].index == local) return 1;
  return 0;
}

static void cqe_posted(long long cycle, int cq) {
  cq_t *c = &cqs[cq];
  fn_t *fn = &fns[c->func];
  vec_t *v;
  int gv;
  if (!c->ien || c->vector >= fn->vcount) return;
  gv = (int)(fn->vbase + c->vector);
  v = &vecs[gv];
  /* a CQE that meets a setting change may be counted under either setting */
  if (coal_change_open(c->func, c->vector)) v->approx = 1;
  if (c->admin || v->coal_off || v->time == 0) {
    /* the firing clears a running timer, which the sweep may have fired first inside its window */
    if (v->timing && !v->approx && timer_expired(v, cycle))
      timer_fired(v->t_lo, c->func, gv);
    else if (v->timing && cycle >= v->t_lo)
      v->approx = 1;
    v->count = 0;
    v->timing = 0;
    vec_fire(cycle, c->func, gv);
    return;
  }

  /* a timer past its latest expiry has fired, and one inside its window leaves the count unknown */
  if (v->timing && timer_expired(v, cycle))
    timer_fired(v->t_lo, c->func, gv);
  else if (v->timing && cycle >= v->t_lo)
    v->approx = 1;

  v->count++;
  if (v->count == 1) {
    v->timing = 1;
    v->t_start = cycle;
    v->t_lo = cycle + (long long)(v->time - 1) * tick_cycles;
    v->t_hi = cycle + (long long)v->time * tick_cycles + SWEEP_CYCLES;
  }
  if (v->count >= v->thr + 1 && !v->approx) {
    v->count = 0;
    v->timing = 0;
    vec_fire(cycle, c->func, gv);
  }
}

/* A setting takes effect between its request and its response. A timer
   already running then runs from its first CQE against the new time, and
   one that has run out by then, or has coalescing disabled or time 0 now,
   fires at the next sweep. The old setting may have fired a timer inside its
   window before the change, which leaves the count unknown. */
static void coal_changed(long long req_cycle, long long cycle, int func, int gv) {
  vec_t *v = &vecs[gv];
  long long expiry;
  if (!v->timing || v->approx) return;
  if (timer_expired(v, cycle)) {
    timer_fired(v->t_lo, func, gv);
    return;
  }
  if (cycle >= v->t_lo) {
    v->approx = 1;
    return;
  }
  if (v->coal_off || v->time == 0) {
    v->t_lo = req_cycle;
    v->t_hi = cycle + SWEEP_CYCLES;
    return;
  }
  v->t_lo = v->t_start + (long long)(v->time - 1) * tick_cycles;
  if (v->t_lo < req_cycle) v->t_lo = req_cycle;
  expiry = v->t_start + (long long)v->time * tick_cycles;
  v->t_hi = (expiry > cycle ? expiry : cycle) + SWEEP_CYCLES;
}

/* queues */

static int local_qidx(int func, unsigned qid) {
  if (qid == 0) return NIOQ + func;
  if (qid > fns[func].qcount) return -1;
  return (int)(fns[func].qbase + qid - 1);
}

static int new_cmd(void) {
  cmds = (cmd_t *)grow(cmds, &capcmds, ncmds + 1, sizeof(cmd_t));
  memset(&cmds[ncmds], 0, sizeof(cmd_t));
  cmds[ncmds].hw_status = -1;
  cmds[ncmds].xfer_err = -1;
  cmds[ncmds].alt_status = -1;
  cmds[ncmds].tag = -1;
  cmds[ncmds].next_disp = -1;
  cmds[ncmds].next_cq = -1;
  cmds[ncmds].last_b_cycle = -1;
  cmds[ncmds].abort_ctl = -1;
  cmds[ncmds].sqe_arrival = -1;
  return ncmds++;
}

static void cq_add_cmd(int cq, int id) {
  cmds[id].next_cq = cqs[cq].first_cmd;
  cqs[cq].first_cmd = id;
}

static void cq_remove_cmd(int cq, int id) {
  int *link = &cqs[cq].first_cmd;
  while (*link >= 0) {
    if (*link == id) {
      *link = cmds[id].next_cq;
      cmds[id].next_cq = -1;
      return;
    }
    link = &cmds[*link].next_cq;
  }
}

static void sq_add_disp(int sq, int id) {
  cmds[id].in_disp = 1;
  cmds[id].next_disp = -1;
  if (sqs[sq].disp_tail >= 0)
    cmds[sqs[sq].disp_tail].next_disp = id;
  else
    sqs[sq].disp_head = id;
  sqs[sq].disp_tail = id;
}

static int sq_pop_disp(int sq) {
  int id = sqs[sq].disp_head;
  if (id < 0) return -1;
  sqs[sq].disp_head = cmds[id].next_disp;
  if (sqs[sq].disp_head < 0) sqs[sq].disp_tail = -1;
  cmds[id].in_disp = 0;
  return id;
}

static void cmd_retire(int id) {
  cmd_t *c = &cmds[id];
  if (!c->live) return;
  c->live = 0;
  if (c->cq >= 0) cq_remove_cmd(c->cq, id);
}

/* command checks at parse */

static void parse_sqe(int id) {
  cmd_t *c = &cmds[id];
  const uint8_t *s = c->sqe;
  unsigned opcode = s[0];
  uint32_t nsid = le32(s + 4);
  uint64_t prp1 = le64(s + 24);
  uint64_t slba = le64(s + 40);
  uint32_t cdw12 = le32(s + 48);
  uint32_t nlb = cdw12 & 0xFFFF;
  int ns_ok = 0;

  c->psdt = (s[1] >> 6) & 3;
  c->cid = (unsigned)s[2] | ((unsigned)s[3] << 8);

  if (c->admin) {
    c->xdir = XDIR_REQ;
    if (c->psdt != 0) c->hw_status = (int)mk_status(0, SC_INVALID_FIELD);
    return;
  }

  c->xdir = opattr[opcode].xdir;
  c->lba = opattr[opcode].lba;
  if (!(c->psdt == 0 || (c->psdt == 1 && cfg_sgl))) {
    c->hw_status = (int)mk_status(0, SC_INVALID_FIELD);
    return;
  }

  if (nsid >= 1 && nsid <= NNS && nss[nsid - 1].valid && attached[c->func][nsid - 1]) {
    ns_ok = 1;
    c->nsidx = nsid - 1;
  } else if (nsid == 0xFFFFFFFFu && opattr[opcode].bcast && !opattr[opcode].lba) {
    ns_ok = 1;
    c->nsidx = 0;
  }
  if (!ns_ok) {
    c->hw_status = (int)mk_status(0, SC_INVALID_NS);
    return;
  }

  if (nsid != 0xFFFFFFFFu) {
    int pract = (cdw12 >> 29) & 1;
    c->pi_en = nss[c->nsidx].pi_type != 0 && opattr[opcode].pi;
    c->pi.type = nss[c->nsidx].pi_type;
    c->pi.blk4k = nss[c->nsidx].blk4k;
    c->pi.pract = pract;
    c->pi.prchk = (int)((cdw12 >> 26) & 7);
    c->pi.ilbrt = le32(s + 56);
    c->pi.lbat = (uint16_t)le32(s + 60);
    c->pi.lbatm = (uint16_t)(le32(s + 60) >> 16);
    if (c->lba) {
      uint64_t nsze = nss[c->nsidx].nsze;
      uint64_t block = nss[c->nsidx].blk4k ? 4096 : 512;
      if (nss[c->nsidx].pi_ext && !(c->pi_en && pract)) block += 8;
      if (slba > nsze || (uint64_t)nlb + 1 > nsze - slba) {
        c->hw_status = (int)mk_status(0, SC_LBA_RANGE);
        return;
      }
      c->host_len = c->xdir == XDIR_NONE ? 0 : (uint32_t)(((uint64_t)nlb + 1) * block);
      if (c->xdir != XDIR_NONE && ((uint64_t)nlb + 1) * block > MDTS_BYTES) {
        c->hw_status = (int)mk_status(0, SC_INVALID_FIELD);
        c->host_len = 0;
        return;
      }
      c->len_known = 1;
    }
  }

  if (c->psdt == 0 && c->xdir != XDIR_NONE && (prp1 & 3)) {
    c->hw_status = (int)mk_status(0, SC_PRP_OFFSET);
    return;
  }
}

/* an SQE read error stops every later fetch of the function, and the SQEs of
   the failing read are dropped, so none of its undispatched commands is sure
   of a CQE */
static void fetch_fatal(long long cycle, int f, unsigned qid) {
  int i;
  if (fns[f].fetch_dead) return;
  fns[f].fetch_dead = 1;
  fns[f].cfs = 1;
  fns[f].cfs_pending = 1;
  raise_event(cycle, EVT_FATAL, f, 1u | ((qid & 0xFFFu) << 16));
  for (i = 0; i < ncmds; i++)
    if (cmds[i].live && cmds[i].func == f && !cmds[i].dispatched && !cmds[i].cqe_seen) cmds[i].optional = 1;
}

static void fetch_entries(long long cycle, int sq, unsigned new_tail) {
  sq_t *q = &sqs[sq];
  unsigned pos = q->tail;
  while (pos != new_tail) {
    int id = new_cmd();
    cmd_t *c = &cmds[id];
    int k;
    c->live = 1;
    c->func = q->func;
    c->sq = sq;
    c->cq = q->cq;
    c->sqid = q->qid;
    c->pos = pos;
    c->upos = q->posted;
    c->admin = sq >= NIOQ;
    for (k = 0; k < 64; k++) c->sqe[k] = img_get(&host_img, q->base + 64ull * pos + (uint64_t)k);
    parse_sqe(id);
    note(cycle, "sqe func %d sq %u pos %u opcode 0x%02x cid %u status 0x%x", c->func, c->sqid, pos, c->sqe[0],
         c->cid, c->hw_status);
    if (host_rd_err(q->base + 64ull * pos, 64)) {
      fetch_fatal(cycle, q->func, q->qid);
      c->live = 0;
      q->posted++;
      pos = (pos + 1) % q->size;
      continue;
    }
    if (fns[q->func].fetch_dead) c->optional = 1;
    if (c->hw_status < 0) sq_add_disp(sq, id);
    cq_add_cmd(c->cq, id);
    q->posted++;
    pos = (pos + 1) % q->size;
  }
  q->tail = new_tail;
}

/* resets of one function */

/* A reset or FLR starts within this many cycles of its handshake, so only
   writes and reads with their AW or AR later than that count against the
   limits below. */
#define DRAIN_START_CYCLES 8
/* data and CQE writes of the function still in the host port's AW register at the start */
#define DRAIN_QUEUED_WRITES 2

static void func_drain_start(long long cycle, int f) {
  int i;
  fns[f].drain_start = cycle;
  fns[f].late_writes = 0;
  fns[f].late_reads = 0;
  fns[f].flush_adm++;
  fns[f].flush_be++;
  for (i = 0; i < ncmds; i++) {
    cmd_t *c = &cmds[i];
    if (!c->live || c->func != f) continue;
    c->optional = 1;
  }
  /* transfers of f stop where they are, so their bytes may or may not land */
  for (i = 0; i < ndones; i++) {
    done_t *d = &dones[i];
    int s;
    uint64_t j;
    if (!d->used || d->cmd < 0 || cmds[d->cmd].func != f) continue;
    d->codes |= (1 << XD_ABORT) | (1 << XD_ERROR) | (1 << XD_OK);
    d->status_any = 1;
    if (d->dir == DIR_B2H)
      for (s = 0; s < d->nsegs; s++)
        for (j = 0; j < d->segs[s].length; j++) img_dont_care(&host_img, d->segs[s].addr + j);
    else
      for (j = 0; j < d->length; j++) img_dont_care(&buf_img, (uint64_t)d->buf_addr + j);
  }
  /* the reset starts up to DRAIN_START_CYCLES after its handshake, and a command parsed before that still
     leaves ahead of the flush marker, so the entries waiting for dispatch stay listed */
  /* an abort taken close to the start, or queued behind other aborts, may also meet the reset unanswered */
  for (i = 0; i < nctlxs; i++)
    if (ctlxs[i].used && ctlxs[i].op == OP_ABORT && ctlxs[i].func == f) {
      ctlxs[i].rc_mask |= 1 << CR_NOT_FOUND;
      if (cycle - ctlxs[i].cycle <= 8 || ctlxs[i].behind) ctlxs[i].rc_mask |= 1 << CR_INVALID;
    }
  /* a running aggregation timer may or may not fire before the drain clears it */
  for (i = 0; i < (int)fns[f].vcount && fns[f].vbase + (unsigned)i < NV; i++)
    if (vecs[fns[f].vbase + (unsigned)i].timing) vecs[fns[f].vbase + (unsigned)i].approx = 1;
}

static void func_queues_remove(int f) {
  int q, i;
  for (q = 0; q < NQ; q++) {
    if (sqs[q].exists && sqs[q].func == f) sqs[q].exists = 0;
    if (cqs[q].exists && cqs[q].func == f) cqs[q].exists = 0;
  }
  for (i = 0; i < ncmds; i++)
    if (cmds[i].live && cmds[i].func == f) {
      cmds[i].released = 1;
      cmd_retire(i);
    }
  /* every MSI-X write of f has its response before the drain ends, so nothing fired earlier is still due */
  for (i = 0; i < (int)fns[f].vcount && fns[f].vbase + (unsigned)i < NV; i++) {
    vec_t *v = &vecs[fns[f].vbase + (unsigned)i];
    v->count = 0;
    v->timing = 0;
    v->approx = 0;
    v->nfires = v->sent;
  }
  fns[f].fetch_dead = 0;
}

static void crst_end(long long cycle, int f) {
  fn_t *fn = &fns[f];
  int i;
  note(cycle, "controller reset of func %d done", f);
  /* an enable cut short by this reset can no longer send its own event */
  for (i = 0; i < nevxs; i++)
    if (evxs[i].used && evxs[i].func == f && evxs[i].etype == EVT_CC_CHANGE && !evxs[i].required) evxs[i].used = 0;
  func_queues_remove(f);
  fn->crst = 0;
  fn->cc = 0;
  fn->rdy = 0;
  fn->rdy_pending = 0;
  fn->cfs = 0;
  fn->shst = 0;
}

static void flr_end(long long cycle, int f) {
  fn_t *fn = &fns[f];
  unsigned i;
  note(cycle, "flr of func %d done", f);
  func_queues_remove(f);
  /* a reset taken over never sent its event, so the type is still armed */
  for (i = 0; i < (unsigned)nevxs; i++)
    if (evxs[i].used && evxs[i].func == f && evxs[i].etype == EVT_RESET_DONE && !evxs[i].required) {
      evxs[i].used = 0;
      fn->evt_state[EVT_RESET_DONE] = ARM_ON;
    }
  fn->flr = 0;
  fn->crst = 0;
  fn->cc = 0;
  fn->rdy = fn->rdy_pending = fn->cfs = fn->shst = 0;
  fn->aqa = 0;
  fn->asq = fn->acq = 0;
  for (i = 0; i < fn->vcount && fn->vbase + i < NV; i++) {
    vecs[fn->vbase + i].mask = 1;
    vecs[fn->vbase + i].pending = 0;
  }
}

/* host reads seen at the port */

static int sqe_read_of(int f, uint64_t addr) {
  int q;
  for (q = 0; q < NQ; q++)
    if (sqs[q].exists && sqs[q].func == f && addr >= sqs[q].base && addr < sqs[q].base + 64ull * sqs[q].size)
      return q;
  return -1;
}

/* SQE reads of one SQ follow queue order and never pass the posted tail, and
   every entry read without error must get its CQE even when the SQ is deleted */
static void sqe_read(long long cycle, int q, uint64_t addr, int beats) {
  sq_t *s = &sqs[q];
  unsigned pos = (unsigned)((addr - s->base) / 64), count = (unsigned)beats / 2;
  int id;
  if ((addr & 63) || (beats & 1) || count == 0) {
    fail(cycle, "SQE read of func %d SQ %u at 0x%llx with %d beats is not whole entries", s->func, s->qid,
         (unsigned long long)addr, beats);
    return;
  }
  if (pos != (unsigned)(s->fetched % s->size))
    fail(cycle, "SQE read of func %d SQ %u starts at entry %u, expected entry %u", s->func, s->qid, pos,
         (unsigned)(s->fetched % s->size));
  if (s->fetched + count > s->posted)
    fail(cycle, "SQE read of func %d SQ %u takes %u entries from entry %u, but only %llu are posted and not yet read%s",
         s->func, s->qid, count, pos, (unsigned long long)(s->posted - s->fetched),
         s->deleting ? " (SQ being deleted)" : "");
  if (!host_rd_err(addr, (uint64_t)beats * 32) && s->cq >= 0)
    for (id = cqs[s->cq].first_cmd; id >= 0; id = cmds[id].next_cq)
      if (cmds[id].sq == q && cmds[id].upos >= s->fetched && cmds[id].upos < s->fetched + count)
        cmds[id].fetch_seen = 1;
  for (id = 0; id < NSQE_READS; id++)
    if (!sqe_reads[id].used) {
      sqe_reads[id].used = 1;
      sqe_reads[id].q = q;
      sqe_reads[id].func = s->func;
      sqe_reads[id].addr = addr;
      sqe_reads[id].first = s->fetched;
      sqe_reads[id].count = count;
      sqe_reads[id].seq = sqe_read_seq++;
      break;
    }
  s->fetched += count;
}

/* the entries of an SQE read arrive with its last R beat */
void ocn_model_host_rlast(long long cycle, long long addr, int func) {
  int i, pick = -1, id;
  for (i = 0; i < NSQE_READS; i++)
    if (sqe_reads[i].used && sqe_reads[i].func == func && sqe_reads[i].addr == (uint64_t)addr &&
        (pick < 0 || sqe_reads[i].seq < sqe_reads[pick].seq))
      pick = i;
  if (pick < 0) return;
  sqe_reads[pick].used = 0;
  if (!sqs[sqe_reads[pick].q].exists || sqs[sqe_reads[pick].q].cq < 0) return;
  for (id = cqs[sqs[sqe_reads[pick].q].cq].first_cmd; id >= 0; id = cmds[id].next_cq)
    if (cmds[id].sq == sqe_reads[pick].q && cmds[id].upos >= sqe_reads[pick].first &&
        cmds[id].upos < sqe_reads[pick].first + sqe_reads[pick].count)
      cmds[id].sqe_arrival = cycle;
}

/* at most this many host reads of a function, of any client, queued at the
   host port when its reset starts may still be issued after it: those already
   in the AR register */
#define DRAIN_QUEUED_READS 2

void ocn_model_host_ar(long long cycle, long long addr, int beats, int func) {
  fn_t *fn;
  int q;
  if (func < 0 || func >= NF) return;
  fn = &fns[func];
  q = sqe_read_of(func, (uint64_t)addr);
  note(cycle, "host read 0x%llx beats %d func %d%s", (unsigned long long)addr, beats, func, q >= 0 ? " sqe" : "");
  if ((fn->crst || fn->flr) && cycle > fn->drain_start + DRAIN_START_CYCLES &&
      ++fn->late_reads > DRAIN_QUEUED_READS)
    fail(cycle, "%s read at 0x%llx for func %d issued at cycle %lld, read %d after its %s started at %lld",
         q >= 0 ? "SQE fetch" : "list or data", (unsigned long long)addr, func, cycle, fn->late_reads,
         fn->flr ? "FLR" : "controller reset", fn->drain_start);
  if (q >= 0) sqe_read(cycle, q, (uint64_t)addr, beats);
}

/* bar0 */

static void cc_write(long long cycle, int f, uint32_t value) {
  fn_t *fn = &fns[f];
  uint32_t old = fn->cc, nw;
  if (fn->crst) return;
  if (old & CC_EN)
    nw = (old & ~(CC_EN | CC_SHN)) | (value & (CC_EN | CC_SHN));
  else
    nw = value & CC_MASK;
  fn->cc = nw;

  if (!(old & CC_EN) && (nw & CC_EN) && !fn->rdy) {
    unsigned css = (nw >> 4) & 7, mps = (nw >> 7) & 15, ams = (nw >> 11) & 7;
    unsigned asqs = fn->aqa & 0xFFF, acqs = (fn->aqa >> 16) & 0xFFF;
    if (css != 0 || mps > 4 || ams > 1 || asqs == 0 || acqs == 0) {
      note(cycle, "enable of func %d refused", f);
      fn->cfs = 1;
      fn->cfs_pending = 1;
      raise_event(cycle, EVT_FATAL, f, 3);
      return;
    }
    fn->mps = mps;
    {
      int sq = NIOQ + f;
      memset(&sqs[sq], 0, sizeof sqs[sq]);
      memset(&cqs[sq], 0, sizeof cqs[sq]);
      sqs[sq].exists = 1;
      sqs[sq].base = fn->asq;
      sqs[sq].size = asqs + 1;
      sqs[sq].cq = sq;
      sqs[sq].func = f;
      sqs[sq].disp_head = sqs[sq].disp_tail = -1;
      cqs[sq].exists = 1;
      cqs[sq].admin = 1;
      cqs[sq].base = fn->acq;
      cqs[sq].size = acqs + 1;
      cqs[sq].ien = 1;
      cqs[sq].func = f;
      cqs[sq].phase = 1;
      cqs[sq].first_cmd = -1;
    }
    fn->rdy_pending = 1;
    fn->enable_cc = nw;
    note(cycle, "enable of func %d, cc 0x%x", f, nw);
    raise_event(cycle, EVT_CC_CHANGE, f, nw);
    return;
  }

  if ((old & CC_EN) && !(nw & CC_EN)) {
    note(cycle, "controller reset of func %d starts", f);
    if (!fn->flr) reset_view_start(cycle, f);
    if (fn->rdy_pending) {
      /* the enable completes internally and RDY is never seen set, and whether its own event is sent is not specified */
      int i;
      for (i = 0; i < nevxs; i++)
        if (evxs[i].used && evxs[i].func == f && evxs[i].etype == EVT_CC_CHANGE) evxs[i].required = 0;
      fn->evt_state[EVT_CC_CHANGE] = ARM_UNKNOWN;
      fn->rdy_pending = 0;
      fn->rdy = 0;
    }
    fn->crst = 1;
    raise_event(cycle, EVT_CC_CHANGE, f, nw);
    /* the model learns of the end from this event, so it is expected from the start */
    raise_event(cycle, EVT_RESET_DONE, f, 0);
    if (!fn->flr) func_drain_start(cycle, f);
    return;
  }

  if ((old & CC_SHN) != (nw & CC_SHN) && fn->rdy && !fn->rdy_pending) raise_event(cycle, EVT_CC_CHANGE, f, nw);
}

static void doorbell_write(long long cycle, int f, unsigned offset, uint32_t value) {
  fn_t *fn = &fns[f];
  unsigned y = (offset - 0x1000) / 8;
  int is_cq = (offset & 4) != 0;
  unsigned v = value & 0xFFFF;
  int q;
  uint32_t info;
  if (!(fn->rdy || fn->rdy_pending) || fn->crst || fn->flr) return;
  q = local_qidx(f, y);
  info = (y & 0xFFF) | ((uint32_t)v << 16);
  if (!is_cq) {
    sq_t *s = q >= 0 ? &sqs[q] : NULL;
    if (s && s->exists && s->deleting) return;
    if (!s || !s->exists) {
      raise_event(cycle, EVT_SQ_DB, f, info);
      return;
    }
    if (v >= s->size) {
      raise_event(cycle, EVT_SQ_DB, f, info | (1u << 12));
      return;
    }
    note(cycle, "sq doorbell func %d qid %u tail %u", f, y, v);
    fetch_entries(cycle, q, v);
  } else {
    cq_t *c = q >= 0 ? &cqs[q] : NULL;
    unsigned span, step;
    if (!c || !c->exists) {
      raise_event(cycle, EVT_CQ_DB, f, info);
      return;
    }
    if (v >= c->size) {
      raise_event(cycle, EVT_CQ_DB, f, info | (1u << 12));
      return;
    }
    /* the tail moves at each CQE's W handshake, so a head naming a slot whose CQE is decided but not yet
       written is outside the range */
    span = (c->tail + c->size - c->head) % c->size;
    step = (v + c->size - c->head) % c->size;
    if (step > span) {
      raise_event(cycle, EVT_CQ_DB, f, info | (2u << 12));
      return;
    }
    note(cycle, "cq doorbell func %d qid %u head %u", f, y, v);
    c->head = v;
  }
}

static void msix_write(long long cycle, int f, unsigned offset, uint32_t value) {
  fn_t *fn = &fns[f];
  unsigned v = (offset - 0x8000) / 16;
  vec_t *e;
  int gv, was_masked;
  if (v >= fn->vcount) return;
  gv = (int)(fn->vbase + v);
  if (gv >= NV) return;
  e = &vecs[gv];
  switch ((offset >> 2) & 3) {
    case 0:
      e->addr_lo = value & ~3u;
      break;
    case 1:
      e->addr_hi = value;
      break;
    case 2:
      e->data = value;
      break;
    default:
      if ((timers_due(cycle, f) >> (v & 63)) & 1 && !(value & 1) && e->mask) e->approx = 1;
      was_masked = vec_masked(f, gv);
      e->mask = value & 1;
      if (!was_masked && vec_masked(f, gv)) vec_mask_take(cycle, gv, MASK_WINDOW, MASK_WINDOW, 0);
      vec_unmask_check(cycle, f, gv, 0);
      break;
  }
}

static void dword_write(long long cycle, int f, unsigned offset, uint32_t value) {
  fn_t *fn = &fns[f];
  int open = !(fn->cc & CC_EN) && !fn->rdy && !fn->rdy_pending;
  if (offset < 0x1000) {
    switch (offset) {
      case 0x14:
        cc_write(cycle, f, value);
        break;
      case 0x24:
        if (open) fn->aqa = value & 0x0FFF0FFFu;
        break;
      case 0x28:
        if (open) fn->asq = (fn->asq & 0xFFFFFFFF00000000ull) | (value & ~0xFFFu);
        break;
      case 0x2C:
        if (open) fn->asq = (fn->asq & 0xFFFFFFFFull) | ((uint64_t)value << 32);
        break;
      case 0x30:
        if (open) fn->acq = (fn->acq & 0xFFFFFFFF00000000ull) | (value & ~0xFFFu);
        break;
      case 0x34:
        if (open) fn->acq = (fn->acq & 0xFFFFFFFFull) | ((uint64_t)value << 32);
        break;
      default:
        break;
    }
  } else if (offset < 0x8000) {
    doorbell_write(cycle, f, offset, value);
  } else if (offset < 0xC000) {
    msix_write(cycle, f, offset, value);
  }
}

void ocn_model_bar_write(long long cycle, int addr, long long data, int strb) {
  int f = (addr >> 16) & ((1 << func_w) - 1);
  unsigned offset = (unsigned)addr & 0xFFF8u;
  int half;
  if (!cfg_virt && f != 0) return;
  if (fns[f].flr) return;
  for (half = 0; half < 2; half++) {
    if (((strb >> (4 * half)) & 0xF) != 0xF) continue;
    dword_write(cycle, f, offset + 4u * (unsigned)half, (uint32_t)((uint64_t)data >> (32 * half)));
  }
}

static void bar_expect(int f, unsigned offset, uint64_t *expect, uint64_t *dont_care) {
  fn_t *fn = &fns[f];
  *expect = 0;
  *dont_care = 0;
  if (!cfg_virt && f != 0) return;
  if (fn->flr) return;
  if (offset < 0x1000) {
    switch (offset) {
      case 0x00:
        *expect = CAP_VALUE;
        break;
      case 0x08:
        *expect = VS_VALUE;
        break;
      case 0x10:
        *expect = (uint64_t)fn->cc << 32;
        if (fn->crst) *dont_care = (uint64_t)fn->cc << 32;
        break;
      case 0x18: {
        uint32_t csts = (uint32_t)(fn->rdy | (fn->cfs << 1) | (fn->shst << 2));
        uint32_t dc = 0;
        if (fn->rdy_pending || fn->crst) dc |= 1;
        if (fn->crst) dc |= 0xE;
        if (fn->cfs_pending) dc |= 2;
        *expect = (uint64_t)csts << 32;
        *dont_care = (uint64_t)dc << 32;
        break;
      }
      case 0x20:
        *expect = (uint64_t)fn->aqa << 32;
        break;
      case 0x28:
        *expect = fn->asq;
        break;
      case 0x30:
        *expect = fn->acq;
        break;
      default:
        break;
    }
  } else if (offset >= 0x8000 && offset < 0xC000) {
    unsigned v = (offset - 0x8000) / 16;
    if (v < fn->vcount && fn->vbase + v < NV) {
      vec_t *e = &vecs[fn->vbase + v];
      if (offset & 8)
        *expect = e->data | ((uint64_t)(e->mask & 1) << 32);
      else
        *expect = e->addr_lo | ((uint64_t)e->addr_hi << 32);
    }
  } else if (offset >= 0xC000 && offset < 0xC080) {
    unsigned word = (offset - 0xC000) / 8, b;
    for (b = 0; b < 64; b++) {
      unsigned v = word * 64 + b;
      if (v < fn->vcount && fn->vbase + v < NV && vecs[fn->vbase + v].pending) *expect |= 1ull << b;
    }
  }
}

static uint64_t *window_alloc(uint64_t *words) {
  if (!words) words = (uint64_t *)malloc(WINDOW_WORDS * sizeof *words);
  if (!words) {
    fprintf(stderr, "model: out of memory\n");
    exit(1);
  }
  return words;
}

static void window_take(long long cycle, int f, uint64_t *value, uint64_t *dont_care) {
  unsigned w;
  uint64_t unknown = timers_due(cycle, f) | mask_unknown(cycle, f);
  for (w = 0; w < WINDOW_WORDS; w++) bar_expect(f, 8 * w, &value[w], &dont_care[w]);
  dont_care[0xC000 / 8] |= unknown;
}

static void reset_view_start(long long cycle, int f) {
  reset_view_t *v = &reset_views[f];
  v->start = window_alloc(v->start);
  v->start_dc = window_alloc(v->start_dc);
  window_take(cycle, f, v->start, v->start_dc);
  v->taken = cycle;
  v->answered = -1;
}

static void reset_view_end(long long cycle, int f) {
  reset_view_t *v = &reset_views[f];
  if (v->taken < 0) return;
  v->end = window_alloc(v->end);
  v->end_dc = window_alloc(v->end_dc);
  window_take(cycle, f, v->end, v->end_dc);
  v->answered = cycle;
}

/* The values a read answered at cycle may return, one or two. A read taken
   before the handshake of CTL_FLR or of the CC write that starts a controller
   reset is handled as before the start, one taken in the 8 cycles after it
   either way. One taken in the drain and answered after the end reads as in
   the drain, or as after the end when it fell past the drain's internal end,
   which the ports do not show. */
static int bar_views(long long cycle, long long ar_cycle, int f, unsigned offset, uint64_t expect[2],
                     uint64_t dont_care[2]) {
  reset_view_t *v = f < NF ? &reset_views[f] : NULL;
  uint64_t unknown = 0;
  int n = 0;
  int ended = v && v->taken >= 0 && v->answered >= 0 && cycle >= v->answered && ar_cycle < v->answered;
  if (v && v->taken >= 0 && cycle >= v->taken && ar_cycle < v->taken + DRAIN_START_CYCLES) {
    expect[n] = v->start[offset / 8];
    dont_care[n++] = v->start_dc[offset / 8];
    if (ar_cycle < v->taken) return n;
    if (ended) {
      expect[n] = v->end[offset / 8];
      dont_care[n++] = v->end_dc[offset / 8];
      return n;
    }
  } else if (ended && ar_cycle >= v->taken) {
    expect[n] = v->end[offset / 8];
    dont_care[n++] = v->end_dc[offset / 8];
  }
  /* settling the timers and masks can set pending bits, so it comes first */
  if (offset == 0xC000 && f < NF && !fns[f].flr) unknown = timers_due(cycle, f) | mask_unknown(cycle, f);
  bar_expect(f, offset, &expect[n], &dont_care[n]);
  dont_care[n] |= unknown;
  return n + 1;
}

void ocn_model_bar_read_at(long long cycle, long long ar_cycle, int addr, long long data) {
  int f = (addr >> 16) & ((1 << func_w) - 1);
  unsigned offset = (unsigned)addr & 0xFFF8u;
  uint64_t expect[2], dont_care[2];
  int n = bar_views(cycle, ar_cycle, f, offset, expect, dont_care), i;
  for (i = 0; i < n; i++)
    if (((uint64_t)data & ~dont_care[i]) == (expect[i] & ~dont_care[i])) break;
  if (i == n) {
    if (n == 1)
      fail(cycle, "bar read func %d offset 0x%04x returned 0x%016llx, expected 0x%016llx (mask 0x%016llx)", f, offset,
           (unsigned long long)data, (unsigned long long)expect[0], (unsigned long long)~dont_care[0]);
    else
      fail(cycle,
           "bar read func %d offset 0x%04x taken at cycle %lld returned 0x%016llx, expected 0x%016llx (mask "
           "0x%016llx) or 0x%016llx (mask 0x%016llx)",
           f, offset, ar_cycle, (unsigned long long)data, (unsigned long long)expect[0],
           (unsigned long long)~dont_care[0], (unsigned long long)expect[1], (unsigned long long)~dont_care[1]);
    return;
  }
  /* a read of RDY set settles the enable */
  if (offset == 0x18 && fns[f].rdy_pending && ((uint64_t)data >> 32) & 1) {
    fns[f].rdy_pending = 0;
    fns[f].rdy = 1;
  }
}

void ocn_model_bar_read(long long cycle, int addr, long long data) { ocn_model_bar_read_at(cycle, cycle, addr, data); }

/* the read data expected now and its don't-care bits, without a check; bits
   on which two allowed values differ are don't-care */
void ocn_model_bar_peek_at(long long cycle, long long ar_cycle, int addr, long long *data, long long *dont_care) {
  int f = (addr >> 16) & ((1 << func_w) - 1);
  unsigned offset = (unsigned)addr & 0xFFF8u;
  uint64_t expect[2], mask[2];
  int n = bar_views(cycle, ar_cycle, f, offset, expect, mask);
  *data = (long long)expect[0];
  *dont_care = (long long)(n == 1 ? mask[0] : mask[0] | mask[1] | (expect[0] ^ expect[1]));
}

void ocn_model_bar_peek(long long cycle, int addr, long long *data, long long *dont_care) {
  ocn_model_bar_peek_at(cycle, cycle, addr, data, dont_care);
}

void ocn_model_levels(long long cycle, long long msix_en, long long func_mask) {
  int f;
  for (f = 0; f < NF; f++) {
    int en = (int)(((uint64_t)msix_en >> f) & 1), mask = (int)(((uint64_t)func_mask >> f) & 1);
    unsigned i;
    if (en == fns[f].msix_en && mask == fns[f].func_mask) continue;
    {
      uint64_t unknown = timers_due(cycle, f);
      for (i = 0; i < 64; i++)
        if ((unknown >> i) & 1) vecs[fns[f].vbase + i].approx = 1;
    }
    for (i = 0; i < fns[f].vcount && fns[f].vbase + i < NV; i++)
      vecs[fns[f].vbase + i].level_was_masked = vec_masked(f, (int)(fns[f].vbase + i));
    fns[f].msix_en = en;
    fns[f].func_mask = mask;
    for (i = 0; i < fns[f].vcount && fns[f].vbase + i < NV; i++) {
      int gv = (int)(fns[f].vbase + i);
      if (!vecs[gv].level_was_masked && vec_masked(f, gv)) vec_mask_take(cycle, gv, 0, LEVEL_MASK_PBA, 1);
      vec_unmask_check(cycle, f, gv, SWEEP_CYCLES);
    }
  }
}

/* control requests */

static int ctl_expect(int op, int func, unsigned index, int rc_mask, uint64_t arg0, uint64_t arg1) {
  int i;
  for (i = 0; i < nctlxs; i++)
    if (!ctlxs[i].used) break;
  if (i == nctlxs) {
    ctlxs = (ctlx_t *)grow(ctlxs, &capctlxs, nctlxs + 1, sizeof(ctlx_t));
    nctlxs++;
  }
  ctlxs[i].used = 1;
  ctlxs[i].op = op;
  ctlxs[i].func = func;
  ctlxs[i].index = index;
  ctlxs[i].rc_mask = rc_mask;
  ctlxs[i].arg0 = arg0;
  ctlxs[i].arg1 = arg1;
  ctlxs[i].sq = -1;
  ctlxs[i].target = -1;
  ctlxs[i].cycle = 0;
  ctlxs[i].behind = 0;
  return i;
}

#define RC(x) (1 << (x))

static int sq_bound(int cq) {
  int q;
  for (q = 0; q < NQ; q++)
    if (sqs[q].exists && sqs[q].cq == cq) return 1;
  return 0;
}

/* abort table */

enum { ABORT_ENTRIES = 16 };

/* The target is the first command of the SQ with that CID that has not been
   dispatched. It is either aborted or dispatched, and the response must agree
   with whichever is seen first, so the answer is narrowed by each. */
static void abort_install(long long cycle, int f, int q, unsigned cid, unsigned index, uint64_t arg0, uint64_t arg1) {
  int i, held = 0, target = -1, rc = RC(CR_NOT_FOUND), slot;
  for (i = 0; i < nctlxs; i++)
    if (ctlxs[i].used && ctlxs[i].op == OP_ABORT) held++;
  for (i = sqs[q].disp_head; i >= 0 && target < 0; i = cmds[i].next_disp)
    if (cmds[i].cid == cid && !cmds[i].optional && cmds[i].abort_ctl < 0 && !cmds[i].must_abort) target = i;
  for (i = 0; i < ncmds && target < 0; i++) {
    cmd_t *c = &cmds[i];
    if (c->live && c->sq == q && c->cid == cid && c->hw_status >= 0 && !c->cqe_seen && !c->optional &&
        c->abort_ctl < 0 && !c->must_abort)
      target = i;
  }
  if (target >= 0) rc |= RC(CR_ABORTED);
  /* the table is full only while 16 earlier aborts are unanswered */
  if (held >= ABORT_ENTRIES) rc |= RC(CR_BUSY);
  note(cycle, "abort func %d sq %u cid %u, target %d, %d held", f, index, cid, target, held);
  slot = ctl_expect(OP_ABORT, f, index, rc, arg0, arg1);
  ctlxs[slot].cycle = cycle;
  ctlxs[slot].behind = held > 0;
  ctlxs[slot].sq = q;
  ctlxs[slot].target = target;
  if (target >= 0) {
    cmds[target].abortable = 1;
    cmds[target].abort_ctl = slot;
    cmds[target].alt_status = (int)mk_status(0, SC_ABORT_REQ);
  }
}

/* the command's fate is known before the response */
static void abort_settled(int id, int aborted) {
  cmd_t *c = &cmds[id];
  if (c->abort_ctl < 0) return;
  ctlxs[c->abort_ctl].rc_mask &= aborted ? RC(CR_ABORTED) : ~RC(CR_ABORTED);
  ctlxs[c->abort_ctl].target = -1;
  c->abort_ctl = -1;
  c->abortable = 0;
  if (aborted) c->must_abort = 1;
}

void ocn_model_ctl_req(long long cycle, const uint32_t *req) {
  int op = (int)bits(req, 144 + func_w, 5);
  int f = (int)bits(req, 144, func_w);
  unsigned index = (unsigned)bits(req, 128, 16);
  uint64_t arg0 = bits(req, 64, 64), arg1 = bits(req, 0, 64);
  fn_t *fn = &fns[f];
  int draining = fn->crst || fn->flr;
  int rc = RC(CR_OK), slot;
  int global = op == OP_NS_FORMAT || op == OP_OPCODE_ATTR || op == OP_HOST_LIMITS || op == OP_TICK;

  note(cycle, "control op %d func %d index %u arg0 0x%llx arg1 0x%llx", op, f, index, (unsigned long long)arg0,
       (unsigned long long)arg1);
  if (!cfg_virt && f != 0 && !global) {
    (void)ctl_expect(op, f, index, RC(CR_INVALID), arg0, arg1);
    return;
  }

  switch (op) {
    case OP_SQ_CREATE: {
      unsigned size_m1 = (unsigned)(arg1 & 0xFFF), cqid = (unsigned)((arg1 >> 16) & 0xFFFF);
      int q = index ? local_qidx(f, index) : -1;
      int cq = cqid ? local_qidx(f, cqid) : -1;
      if (draining || q < 0 || sqs[q].exists || cq < 0 || !cqs[cq].exists || size_m1 < 1 || (arg0 & 0xFFF))
        rc = RC(CR_INVALID);
      else {
        sq_t *s = &sqs[q];
        memset(s, 0, sizeof *s);
        s->exists = 1;
        s->base = arg0;
        s->size = size_m1 + 1;
        s->cq = cq;
        s->func = f;
        s->qid = index;
        s->disp_head = s->disp_tail = -1;
      }
      break;
    }
    case OP_CQ_CREATE: {
      unsigned size_m1 = (unsigned)(arg1 & 0xFFF), vector = (unsigned)((arg1 >> 16) & 0x3FF);
      int q = index ? local_qidx(f, index) : -1;
      if (draining || q < 0 || cqs[q].exists || vector >= fn->vcount || size_m1 < 1 || (arg0 & 0xFFF))
        rc = RC(CR_INVALID);
      else {
        cq_t *c = &cqs[q];
        memset(c, 0, sizeof *c);
        c->exists = 1;
        c->base = arg0;
        c->size = size_m1 + 1;
        c->vector = vector;
        c->ien = (int)((arg1 >> 32) & 1);
        c->func = f;
        c->qid = index;
        c->phase = 1;
        c->first_cmd = -1;
      }
      break;
    }
    case OP_SQ_DELETE: {
      int q = local_qidx(f, index);
      if (draining || q < 0 || !sqs[q].exists || sqs[q].deleting)
        rc = RC(CR_INVALID);
      else {
        int id;
        sqs[q].deleting = 1;
        /* entries not yet dispatched may be fetched or not, and complete with SQ deletion status if fetched,
           but one that already passed the parser still leaves on its queue */
        for (id = sqs[q].disp_head; id >= 0; id = cmds[id].next_disp) {
          cmds[id].optional = 1;
          cmds[id].alt_status = (int)mk_status(0, SC_ABORT_SQDEL);
        }
        for (id = 0; id < nctlxs; id++)
          if (ctlxs[id].used && ctlxs[id].op == OP_ABORT && ctlxs[id].sq == q) ctlxs[id].rc_mask |= RC(CR_NOT_FOUND);
        for (id = 0; id < ncmds; id++)
          if (cmds[id].live && cmds[id].sq == q && cmds[id].hw_status >= 0 && !cmds[id].cqe_seen) {
            cmds[id].optional = 1;
            cmds[id].alt_status = (int)mk_status(0, SC_ABORT_SQDEL);
          }
      }
      break;
    }
    case OP_CQ_DELETE: {
      int q = local_qidx(f, index);
      if (draining || q < 0 || !cqs[q].exists || sq_bound(q))
        rc = RC(CR_INVALID);
      else
        cqs[q].exists = 0;
      break;
    }
    case OP_FUNC_RES: {
      unsigned qbase = (unsigned)(arg0 & 0x3FF), qcount = (unsigned)((arg0 >> 16) & 0x7FF);
      unsigned vbase = (unsigned)((arg0 >> 32) & 0x3FF), vcount = (unsigned)((arg0 >> 48) & 0x7FF);
      if ((int)qcount > NIOQ || (int)vcount > NV || (int)(qbase + qcount) > NIOQ || (int)(vbase + vcount) > NV)
        rc = RC(CR_INVALID);
      else {
        fn->qbase = qbase;
        fn->qcount = qcount;
        fn->vbase = vbase;
        fn->vcount = vcount;
      }
      break;
    }
    case OP_TAG_PART: {
      unsigned reserved = (unsigned)(arg0 & 0x1FFF), total = 0;
      int g;
      for (g = 0; g < NF; g++) total += g == f ? reserved : fns[g].tag_reserved;
      if (total > (unsigned)(NTAG - 6 * (cfg_virt ? NF : 1)))
        rc = RC(CR_INVALID);
      else {
        fn->tag_reserved = reserved;
        fn->tag_cap = (unsigned)((arg0 >> 16) & 0x1FFF);
        fn->tag_cap_set = 1;
      }
      break;
    }
    case OP_FETCH_WEIGHT:
      if ((arg0 & 0xFFFF) < 1) rc = RC(CR_INVALID);
      break;
    case OP_DMA_WEIGHT:
      if ((arg0 & 0xFFFFFF) < 4096) rc = RC(CR_INVALID);
      break;
    case OP_ARB:
      break;
    case OP_FETCH_LIMIT:
      if ((arg0 & 0x3F) < 1 || (int)(arg0 & 0x3F) > fetch_rd_slots) rc = RC(CR_INVALID);
      break;
    case OP_NS_FORMAT: {
      unsigned pi_type = (unsigned)((arg1 >> 2) & 3);
      if (index >= NNS || (pi_type && !((arg1 >> 4) & 1)) || (pi_type && !cfg_pi))
        rc = RC(CR_INVALID);
      else {
        nss[index].valid = (int)(arg1 & 1);
        nss[index].nsze = arg0;
        nss[index].blk4k = (int)((arg1 >> 1) & 1);
        nss[index].pi_type = (int)pi_type;
        nss[index].pi_ext = (int)((arg1 >> 4) & 1);
      }
      break;
    }
    case OP_NS_ATTACH:
      if (index >= NNS)
        rc = RC(CR_INVALID);
      else
        attached[f][index] = (uint8_t)(arg0 & 1);
      break;
    case OP_OPCODE_ATTR:
      set_opattr((int)(index & 0xFF), (int)(arg0 & 3), (int)((arg0 >> 2) & 1), (int)((arg0 >> 3) & 1),
                 (int)((arg0 >> 4) & 1));
      break;
    case OP_VEC_COAL:
      if (index >= fn->vcount || fn->vbase + index >= NV)
        rc = RC(CR_INVALID);
      else {
        vec_t *v = &vecs[fn->vbase + index];
        v->thr = (unsigned)(arg0 & 0xFF);
        v->time = (unsigned)((arg0 >> 8) & 0xFF);
        v->coal_off = (int)((arg0 >> 16) & 1);
      }
      break;
    case OP_ABORT: {
      int q = local_qidx(f, index);
      if (draining || q < 0 || !sqs[q].exists) {
        rc = RC(CR_INVALID);
        break;
      }
      abort_install(cycle, f, q, (unsigned)(arg0 & 0xFFFF), index, arg0, arg1);
      return;
    }
    case OP_FLR:
      if (fn->flr)
        rc = RC(CR_BUSY);
      else {
        int already = fn->crst;
        reset_view_start(cycle, f);
        fn->flr = 1;
        if (!already) func_drain_start(cycle, f);
        if (already) {
          /* the flr takes the drain over and ends without a reset done event, unless the reset was already in
             its last cycles, when the reset ends first and the flr drains again */
          int i;
          for (i = 0; i < nevxs; i++)
            if (evxs[i].used && evxs[i].func == f && evxs[i].etype == EVT_RESET_DONE) evxs[i].required = 0;
        }
      }
      break;
    case OP_SHN_STATUS:
      if (fn->flr)
        rc = RC(CR_INVALID);
      else
        fn->shst = (int)(arg0 & 3);
      break;
    case OP_EVT_REARM:
      if ((index & 7) == 7)
        rc = RC(CR_INVALID);
      else {
        int t = (int)(index & 7);
        if (fn->evt_state[t] != ARM_ON) fn->evt_state[t] = ARM_REARMING;
        /* an event dropped just before may be raised in the block after this request, or after its
           response, so it may be sent */
        if (fn->evt_dropped[t] && cycle - fn->evt_drop_cycle[t] <= EVENT_RAISE_CYCLES) {
          expect_event(t, f, fn->evt_drop_info[t], 0);
          fn->evt_late[t] = 1;
        }
        fn->evt_dropped[t] = 0;
      }
      break;
    case OP_HOST_LIMITS:
      if ((arg0 & 0x7F) == 0 || (int)(arg0 & 0x7F) > data_rd_slots) rc = RC(CR_INVALID);
      break;
    case OP_TICK:
      if ((arg0 & 0xFFFFFFFFull) == 0)
        rc = RC(CR_INVALID);
      else
        tick_cycles = (long long)(arg0 & 0xFFFFFFFFull);
      break;
    default:
      rc = RC(CR_INVALID);
      break;
  }
  slot = ctl_expect(op, f, index, rc, arg0, arg1);
  ctlxs[slot].cycle = cycle;
}

void ocn_model_ctl_rsp(long long cycle, const uint32_t *rsp) {
  int op = (int)bits(rsp, 51 + func_w, 5);
  int f = (int)bits(rsp, 51, func_w);
  unsigned index = (unsigned)bits(rsp, 35, 16);
  int rc = (int)bits(rsp, 32, 3);
  uint32_t data = (uint32_t)bits(rsp, 0, 32);
  int i;
  for (i = 0; i < nctlxs; i++)
    if (ctlxs[i].used && ctlxs[i].op == op && ctlxs[i].func == f && ctlxs[i].index == index) break;
  if (i == nctlxs) {
    fail(cycle, "control response op %d func %d index %u with no request outstanding", op, f, index);
    return;
  }
  ctlxs[i].used = 0;
  if (!(ctlxs[i].rc_mask & RC(rc)))
    fail(cycle, "control response op %d func %d index %u rc %d, expected one of mask 0x%x", op, f, index, rc,
         ctlxs[i].rc_mask);
  if (op == OP_ABORT && ctlxs[i].target >= 0) {
    cmd_t *c = &cmds[ctlxs[i].target];
    c->abort_ctl = -1;
    c->abortable = 0;
    if (rc == CR_ABORTED) {
      c->must_abort = 1;
    } else {
      if (c->alt_status == (int)mk_status(0, SC_ABORT_REQ)) c->alt_status = -1;
      if (c->optional == 0 && c->in_disp == 0 && c->hw_status < 0 && !c->dispatched && c->live)
        fail(cycle, "abort of cid %u answered %d, but the command was passed over and never dispatched", c->cid, rc);
    }
  }
  if (data != 0) fail(cycle, "control response op %d data 0x%x, expected 0", op, data);
  if (rc != CR_OK) return;

  switch (op) {
    case OP_SQ_DELETE: {
      int q = local_qidx(f, index), id;
      if (q < 0) break;
      for (id = 0; id < ncmds; id++)
        if (cmds[id].live && cmds[id].sq == q && !cmds[id].cqe_seen && (!cmds[id].optional || cmds[id].fetch_seen))
          fail(cycle, "SQ %u of func %d deleted with command cid %u still without CQE%s", index, f, cmds[id].cid,
               cmds[id].fetch_seen ? ", though its SQE was read" : "");
      for (id = 0; id < ncmds; id++)
        if (cmds[id].live && cmds[id].sq == q && !cmds[id].cqe_seen) {
          cmds[id].released = 1;
          cmd_retire(id);
        }
      sqs[q].exists = 0;
      sqs[q].deleting = 0;
      break;
    }
    case OP_FLR:
      reset_view_end(cycle, f);
      flr_end(cycle, f);
      break;
    case OP_VEC_COAL:
      if (index < fns[f].vcount && fns[f].vbase + index < NV)
        coal_changed(ctlxs[i].cycle, cycle, f, (int)(fns[f].vbase + index));
      break;
    case OP_EVT_REARM: {
      fn_t *fn = &fns[f];
      int t = (int)(index & 7);
      if (fn->evt_has_kept[t]) {
        fn->evt_has_kept[t] = 0;
        expect_event(t, f, fn->evt_kept[t], 1);
        fn->evt_state[t] = ARM_OFF;
      } else if (fn->evt_state[t] == ARM_REARMING) {
        fn->evt_state[t] = fn->evt_late[t] ? ARM_UNKNOWN : ARM_ON;
      }
      fn->evt_late[t] = 0;
      break;
    }
    default:
      break;
  }
}

/* commands out */

static int check_dispatch(long long cycle, const char *queue, int f, int q, unsigned tag, const uint8_t *sqe) {
  int id;
  if (q < 0 || !sqs[q].exists) {
    fail(cycle, "%s command for func %d from a queue that does not exist", queue, f);
    return -1;
  }
  id = sqs[q].disp_head;
  while (id >= 0 && memcmp(cmds[id].sqe, sqe, 64) != 0 && (cmds[id].optional || cmds[id].abortable ||
                                                          cmds[id].must_abort))
    id = cmds[id].next_disp;
  if (id < 0) {
    fail(cycle, "%s command func %d sqid %u opcode 0x%02x cid %u not expected", queue, f, sqs[q].qid, sqe[0],
         (unsigned)sqe[2] | ((unsigned)sqe[3] << 8));
    return -1;
  }
  if (memcmp(cmds[id].sqe, sqe, 64) != 0) {
    fail(cycle, "%s command func %d sqid %u: SQE (opcode 0x%02x cid %u) differs from the next in queue order "
         "(opcode 0x%02x cid %u, position %u)",
         queue, f, sqs[q].qid, sqe[0], (unsigned)sqe[2] | ((unsigned)sqe[3] << 8), cmds[id].sqe[0], cmds[id].cid,
         cmds[id].pos);
    return -1;
  }
  /* entries passed over were never dispatched: a deleted SQ's or an aborted one */
  while (sqs[q].disp_head != id) {
    int skipped = sq_pop_disp(q);
    if (cmds[skipped].abortable || cmds[skipped].must_abort) {
      abort_settled(skipped, 1);
      cmds[skipped].alt_status = (int)mk_status(0, SC_ABORT_REQ);
    } else {
      cmds[skipped].alt_status = (int)mk_status(0, SC_ABORT_SQDEL);
    }
  }
  if (cmds[id].must_abort)
    fail(cycle, "%s command func %d cid %u dispatched after its abort was answered CR_ABORTED", queue, f, cmds[id].cid);
  abort_settled(id, 0);
  cmds[id].alt_status = -1;
  cmds[id].abortable = 0;
  if (!fns[f].crst && !fns[f].flr) cmds[id].optional = 0;
  sq_pop_disp(q);
  if (tag_cmd[tag] >= 0 && cmds[tag_cmd[tag]].live && !cmds[tag_cmd[tag]].released)
    fail(cycle, "%s command func %d cid %u got tag %u, still held by cid %u", queue, f, cmds[id].cid, tag,
         cmds[tag_cmd[tag]].cid);
  tag_cmd[tag] = id;
  cmds[id].dispatched = 1;
  cmds[id].tag = (int)tag;
  return id;
}

/* A command of a function whose reset or FLR handshake has been seen may still
   leave ahead of its flush marker when its SQE arrived by the latest start of
   the drain. Without the SQE's arrival the dispatch cycle stands in for it. */
static int dispatch_in_reset_ok(int f, int flush_owed, long long arrival) {
  fn_t *fn = &fns[f];
  if (!(fn->crst || fn->flr)) return flush_owed <= 0;
  return flush_owed > 0 && arrival <= fn->drain_start + DRAIN_START_CYCLES;
}

static long long sqe_arrival(long long cycle, int id) {
  return cmds[id].sqe_arrival >= 0 ? cmds[id].sqe_arrival : cycle;
}

/* commands dispatched and not yet released hold tags within the function's limits */
static void check_tag_limits(long long cycle, int f, int admin) {
  int t, held = 0;
  unsigned limit = admin ? ADMIN_TAGS : fns[f].tag_reserved + (fns[f].tag_cap_set ? fns[f].tag_cap : NTAG);
  for (t = 0; t < NTAG; t++) {
    int id = tag_cmd[t];
    if (id >= 0 && cmds[id].live && cmds[id].dispatched && !cmds[id].released && cmds[id].func == f &&
        cmds[id].admin == admin)
      held++;
  }
  if ((unsigned)held > limit)
    fail(cycle, "func %d holds %d %s tags at dispatch, limit %u", f, held, admin ? "admin" : "I/O", limit);
}

void ocn_model_adm_cmd(long long cycle, const uint32_t *msg) {
  int kind = (int)bits(msg, 512 + tag_w + func_w, 1);
  int f = (int)bits(msg, 512 + tag_w, func_w);
  unsigned tag = (unsigned)bits(msg, 512, tag_w);
  uint8_t sqe[64];
  int id;
  if (kind) {
    if (fns[f].flush_adm <= 0)
      fail(cycle, "admin flush marker for func %d without a reset", f);
    else
      fns[f].flush_adm--;
    return;
  }
  /* a reset that cleared an enable still running leaves RDY clear, and commands parsed before its start
     may still leave */
  if (!fns[f].rdy && !fns[f].rdy_pending && !fns[f].crst && !fns[f].flr)
    fail(cycle, "admin command for func %d, which is not enabled", f);
  sqe_bytes(msg, sqe);
  id = check_dispatch(cycle, "admin", f, NIOQ + f, tag, sqe);
  if (id < 0) return;
  if (!dispatch_in_reset_ok(f, fns[f].flush_adm, sqe_arrival(cycle, id)))
    fail(cycle, "admin command for func %d cid %u, whose SQE arrived at %lld, after its reset started at %lld", f,
         cmds[id].cid, sqe_arrival(cycle, id), fns[f].drain_start);
  cmds[id].source = OCN_SRC_FW;
  check_tag_limits(cycle, f, 1);
  note(cycle, "admin command func %d cid %u opcode 0x%02x tag %u", f, cmds[id].cid, sqe[0], tag);
}

void ocn_model_be_cmd(long long cycle, const uint32_t *msg) {
  int kind = (int)bits(msg, 553 + nsidx_w + tag_w + func_w, 1);
  int f = (int)bits(msg, 553 + nsidx_w + tag_w, func_w);
  unsigned tag = (unsigned)bits(msg, 553 + nsidx_w, tag_w);
  unsigned sqid = (unsigned)bits(msg, 537 + nsidx_w, 16);
  unsigned nsidx = (unsigned)bits(msg, 537, nsidx_w);
  uint32_t host_len = (uint32_t)bits(msg, 513, 24);
  int pi_en = (int)bits(msg, 512, 1);
  uint8_t sqe[64];
  int id, q;
  cmd_t *c;
  if (kind) {
    if (fns[f].flush_be <= 0)
      fail(cycle, "back-end flush marker for func %d without a reset", f);
    else
      fns[f].flush_be--;
    return;
  }
  sqe_bytes(msg, sqe);
  q = sqid ? local_qidx(f, sqid) : -1;
  if (q < 0) {
    fail(cycle, "I/O command func %d names sqid %u, which is not an I/O queue", f, sqid);
    return;
  }
  id = check_dispatch(cycle, "I/O", f, q, tag, sqe);
  if (id < 0) return;
  if (!dispatch_in_reset_ok(f, fns[f].flush_be, sqe_arrival(cycle, id)))
    fail(cycle, "I/O command for func %d cid %u, whose SQE arrived at %lld, after its reset started at %lld", f,
         cmds[id].cid, sqe_arrival(cycle, id), fns[f].drain_start);
  c = &cmds[id];
  c->source = OCN_SRC_BE;
  check_tag_limits(cycle, f, 0);
  note(cycle, "I/O command func %d sqid %u cid %u opcode 0x%02x tag %u", f, sqid, c->cid, sqe[0], tag);
  if (nsidx != c->nsidx) fail(cycle, "I/O command cid %u nsidx %u, expected %u", c->cid, nsidx, c->nsidx);
  if (host_len != (c->len_known ? c->host_len : 0))
    fail(cycle, "I/O command cid %u host_len %u, expected %u", c->cid, host_len, c->len_known ? c->host_len : 0);
  if (pi_en != c->pi_en) fail(cycle, "I/O command cid %u pi_en %d, expected %d", c->cid, pi_en, c->pi_en);
}

/* transfers */

static void add_seg(ocn_seg_t *segs, int max_segs, int *nsegs, uint64_t addr, uint64_t length) {
  if (*nsegs > 0 && segs[*nsegs - 1].addr + segs[*nsegs - 1].length == addr) {
    segs[*nsegs - 1].length += (uint32_t)length;
    return;
  }
  if (*nsegs < max_segs) {
    segs[*nsegs].addr = addr;
    segs[*nsegs].length = (uint32_t)length;
  }
  (*nsegs)++;
}

static int walk_read_err;
/* host data offset of the first byte whose list entry read failed */
static uint64_t walk_read_pos;
/* set to walk past offset errors, to find every byte a failing transfer may still reach */
static int walk_lenient;

static int prp_list_entry(uint64_t prp2, uint64_t page, uint64_t entries, uint64_t k, uint64_t *out) {
  uint64_t base = prp2, left = entries;
  if ((prp2 & 7) && !walk_lenient) return (int)mk_status(0, SC_PRP_OFFSET);
  for (;;) {
    uint64_t cap = (page - (base & (page - 1))) / 8;
    if (left > cap) {
      uint64_t usable = cap - 1;
      if (k < usable) break;
      k -= usable;
      left -= usable;
      if (host_rd_err(base + 8 * (cap - 1), 8)) walk_read_err = 1;
      base = img_get64(&host_img, base + 8 * (cap - 1));
      /* an entry inside a list, the pointer to the next list page included, has no page offset */
      if ((base & (page - 1)) && !walk_lenient) return (int)mk_status(0, SC_PRP_OFFSET);
    } else {
      break;
    }
  }
  if (host_rd_err(base + 8 * k, 8)) walk_read_err = 1;
  *out = img_get64(&host_img, base + 8 * k);
  return 0;
}

int ocn_model_prp_walk(uint64_t prp1, uint64_t prp2, unsigned mps, uint32_t host_len, uint32_t offset,
                       uint32_t length, ocn_seg_t *segs, int max_segs, int *nsegs) {
  uint64_t page = 4096ull << mps;
  uint64_t first = page - (prp1 & (page - 1));
  uint64_t npages, pos = offset, end = (uint64_t)offset + length;
  if (first > host_len) first = host_len;
  npages = 1 + (host_len > first ? ((uint64_t)host_len - first + page - 1) / page : 0);
  *nsegs = 0;
  while (pos < end) {
    uint64_t start, size, addr, take;
    if (pos < first) {
      start = 0;
      size = first;
      addr = prp1;
    } else {
      uint64_t index = 1 + (pos - first) / page;
      start = first + (index - 1) * page;
      size = page;
      if (npages == 2) {
        addr = prp2;
      } else {
        int had_err = walk_read_err;
        int status = prp_list_entry(prp2, page, npages - 1, index - 1, &addr);
        if (status) return status;
        if (walk_read_err && !had_err) walk_read_pos = pos;
      }
      if ((addr & (page - 1)) && !walk_lenient) return (int)mk_status(0, SC_PRP_OFFSET);
    }
    take = size - (pos - start);
    if (take > end - pos) take = end - pos;
    add_seg(segs, max_segs, nsegs, addr + (pos - start), take);
    pos += take;
  }
  return 0;
}

static int done_slot(void) {
  int i;
  for (i = 0; i < ndones; i++)
    if (!dones[i].used) break;
  if (i == ndones) {
    dones = (done_t *)grow(dones, &capdones, ndones + 1, sizeof(done_t));
    ndones++;
  }
  free(dones[i].segs);
  memset(&dones[i], 0, sizeof dones[i]);
  dones[i].used = 1;
  dones[i].cmd = -1;
  return i;
}

static void expect_done(int source, unsigned tag, int code, unsigned status, int cmd) {
  int i = done_slot();
  dones[i].source = source;
  dones[i].tag = tag;
  dones[i].codes = 1 << code;
  dones[i].status = status;
  dones[i].cmd = cmd;
}

#define MAX_SEGS 4096

/* an error of a transfer, placed between lo and hi in the command's host data */
typedef struct {
  int status;
  uint64_t lo, hi;
  int response;
} xfer_err_t;

static void add_err(xfer_err_t *errs, int *nerrs, int status, uint64_t lo, uint64_t hi, int response) {
  errs[*nerrs].status = status;
  errs[*nerrs].lo = lo;
  errs[*nerrs].hi = hi;
  errs[*nerrs].response = response;
  (*nerrs)++;
}

/* the first host burst with an error response decides the place of a host
   read error (H2B) or write error (B2H). Bursts are the pieces of each
   segment within one 512-byte block, and a chunk edge may split one, so the
   place lies between the start of the piece and its first failing beat. */
static void burst_err(xfer_err_t *errs, int *nerrs, const ocn_seg_t *segs, int nsegs, uint32_t offset, int write) {
  uint64_t pos = offset;
  int s;
  for (s = 0; s < nsegs; s++) {
    uint64_t addr = segs[s].addr, left = segs[s].length;
    if (segs[s].bucket) {
      pos += left;
      continue;
    }
    while (left > 0) {
      uint64_t take = 512 - (addr & 511);
      if (take > left) take = left;
      if (write ? in_erange(host_err, host_nerr, addr, take, 1) : host_rd_err(addr, take)) {
        uint64_t beat = addr;
        while (!in_erange(host_err, host_nerr, beat & ~31ull, 32, write)) beat = (beat & ~31ull) + 32;
        add_err(errs, nerrs, (int)mk_status(0, SC_DATA_XFER), pos, pos + (beat > addr ? beat - addr : 0), 1);
        return;
      }
      pos += take;
      addr += take;
      left -= take;
    }
  }
}

/* The error first in data order decides, and a response error wins over a PI
   error at the same byte. Places that overlap with different statuses are
   beyond the model. */
static uint64_t first_err_lo;

static int first_err(long long cycle, unsigned tag, const xfer_err_t *errs, int nerrs) {
  int i, win = -1;
  for (i = 0; i < nerrs; i++)
    if (win < 0 || errs[i].lo < errs[win].lo || (errs[i].lo == errs[win].lo && errs[i].response > errs[win].response))
      win = i;
  if (win < 0) return -1;
  first_err_lo = errs[win].lo;
  for (i = 0; i < nerrs; i++) {
    int before;
    if (i == win || errs[i].status == errs[win].status) continue;
    before = errs[win].hi < errs[i].lo || (errs[win].hi == errs[i].lo && errs[win].response >= errs[i].response);
    if (!before)
      fail(cycle, "transfer for tag %u meets errors 0x%x and 0x%x at places the model cannot order", tag,
           errs[win].status, errs[i].status);
  }
  return errs[win].status;
}

static void xfer_request(long long cycle, int source, const uint32_t *msg) {
  unsigned tag = (unsigned)bits(msg, 184, tag_w);
  int dir = (int)bits(msg, 183, 1);
  uint32_t offset = (uint32_t)bits(msg, 159, 24);
  uint32_t length = (uint32_t)bits(msg, 135, 24);
  uint32_t total = (uint32_t)bits(msg, 111, 24);
  uint32_t buf_addr = (uint32_t)bits(msg, 79, 32);
  int id = tag_cmd[tag];
  cmd_t *c;
  uint32_t host_len;
  int reject = 0, status, i, nsegs = 0;
  ocn_seg_t *segs;
  int err_status = -1;
  uint32_t buf_len;
  uint8_t *host_bytes, *buf_bytes;
  xfer_err_t errs[4];
  int nerrs;

  if (id < 0 || !cmds[id].live || cmds[id].released) {
    expect_done(source, tag, XD_REJECT, 0, -1);
    return;
  }
  c = &cmds[id];
  if (fns[c->func].crst || fns[c->func].flr) {
    expect_done(source, tag, XD_ABORT, 0, id);
    return;
  }
  if (!c->dispatched || c->source != source || c->cpl || c->xfer_active) reject = 1;
  host_len = c->len_known ? c->host_len : total;
  if (length < 1 || (uint64_t)offset + length > host_len) reject = 1;
  if (c->len_known ? total != c->host_len : (total < 1 || total > MDTS_BYTES)) reject = 1;
  if (c->xdir == XDIR_NONE) reject = 1;
  if (c->xdir == XDIR_H2B && dir != DIR_H2B) reject = 1;
  if (c->xdir == XDIR_B2H && dir != DIR_B2H) reject = 1;
  if (c->xdir == XDIR_REQ && c->dir_fixed && dir != c->dir) reject = 1;
  if (c->pi_en) {
    uint32_t block = (c->pi.blk4k ? 4096u : 512u) + (c->pi.pract ? 0u : 8u);
    if (offset % block || length % block) reject = 1;
  }
  if (reject) {
    note(cycle, "transfer tag %u rejected", tag);
    expect_done(source, tag, XD_REJECT, 0, id);
    return;
  }

  if (!c->len_known) {
    c->len_known = 1;
    c->host_len = total;
  }
  if (c->xdir == XDIR_REQ && !c->dir_fixed) {
    c->dir_fixed = 1;
    c->dir = dir;
  }
  if (c->xfer_err >= 0) {
    expect_done(source, tag, XD_ERROR, (unsigned)c->xfer_err, id);
    c->xfer_active = 1;
    return;
  }
  segs = (ocn_seg_t *)calloc(MAX_SEGS, sizeof(ocn_seg_t));
  walk_read_err = 0;
  if (c->psdt == 1)
    status = ocn_model_sgl_walk(c->sqe + 24, dir == DIR_B2H, offset, length, segs, MAX_SEGS, &nsegs);
  else
    status = ocn_model_prp_walk(le64(c->sqe + 24), le64(c->sqe + 32), fns[c->func].mps, c->host_len, offset, length,
                                segs, MAX_SEGS, &nsegs);
  if (!status && nsegs > MAX_SEGS) fail(cycle, "transfer for tag %u has more host segments than the model holds", tag);
  if (nsegs > MAX_SEGS) nsegs = MAX_SEGS;
  buf_len = c->pi_en ? ocn_model_pi_buf_len(&c->pi, length) : length;

  /* every error the transfer meets, each at its place in the host data */
  nerrs = 0;
  if (status) {
    uint64_t covered = 0;
    for (i = 0; i < nsegs; i++) covered += segs[i].length;
    add_err(errs, &nerrs, status, offset + covered, offset + covered, 1);
  } else if (walk_read_err) {
    add_err(errs, &nerrs, (int)mk_status(0, SC_DATA_XFER), walk_read_pos, walk_read_pos, 1);
  }
  burst_err(errs, &nerrs, segs, nsegs, offset, dir == DIR_B2H);
  if (in_erange(buf_err, buf_nerr, buf_addr, buf_len, dir == DIR_H2B)) {
    /* buffer bursts are not tied to host data, so only the failing beat bounds the place */
    uint64_t j = 0;
    while (j < buf_len && !in_erange(buf_err, buf_nerr, ((uint64_t)buf_addr + j) & ~31ull, 32, dir == DIR_H2B)) j++;
    if (c->pi_en && c->pi.pract) j = j / ((c->pi.blk4k ? 4096u : 512u) + 8u) * (c->pi.blk4k ? 4096u : 512u);
    add_err(errs, &nerrs, (int)mk_status(0, SC_INTERNAL), offset, offset + j, 1);
  }

  /* both sides of the transfer as byte streams, with protection information applied */
  host_bytes = (uint8_t *)calloc(length, 1);
  buf_bytes = (uint8_t *)calloc(buf_len, 1);
  if (!status) {
    int s;
    uint64_t j, k = 0;
    if (dir == DIR_B2H) {
      for (j = 0; j < buf_len; j++) buf_bytes[j] = img_get(&buf_img, (uint64_t)buf_addr + j);
      if (c->pi_en)
        status = ocn_model_pi_move(&c->pi, 1, offset, buf_bytes, buf_len, host_bytes);
      else
        memcpy(host_bytes, buf_bytes, length);
    } else {
      for (s = 0; s < nsegs; s++)
        for (j = 0; j < segs[s].length; j++, k++) host_bytes[k] = img_get(&host_img, segs[s].addr + j);
      if (c->pi_en)
        status = ocn_model_pi_move(&c->pi, 0, offset, host_bytes, length, buf_bytes);
      else
        memcpy(buf_bytes, host_bytes, length);
    }
    if (status) {
      uint32_t block = c->pi.blk4k ? 4096u : 512u;
      uint64_t last = c->pi.pract ? (uint64_t)(ocn_model_pi_failed_block + 1) * block - 1
                                  : (uint64_t)(ocn_model_pi_failed_block + 1) * (block + 8u) - 1;
      add_err(errs, &nerrs, status, offset + last, offset + last, 0);
    }
  }
  err_status = first_err(cycle, tag, errs, nerrs);

  i = done_slot();
  dones[i].source = source;
  dones[i].tag = tag;
  dones[i].cmd = id;
  dones[i].dir = dir;
  dones[i].buf_addr = buf_addr;
  dones[i].length = buf_len;
  dones[i].segs = segs;
  dones[i].nsegs = nsegs;
  c->xfer_active = 1;

  if (err_status >= 0) {
    int s;
    uint64_t j;
    note(cycle, "transfer tag %u will fail with status 0x%x", tag, err_status);
    dones[i].codes = 1 << XD_ERROR;
    dones[i].status = (unsigned)err_status;
    c->xfer_err = err_status;
    if (status && c->psdt == 0 && dir == DIR_B2H) {
      /* past a PRP error the block may still have written part of the range */
      walk_lenient = 1;
      (void)ocn_model_prp_walk(le64(c->sqe + 24), le64(c->sqe + 32), fns[c->func].mps, c->host_len, offset, length,
                               segs, MAX_SEGS, &nsegs);
      walk_lenient = 0;
      dones[i].nsegs = nsegs > MAX_SEGS ? MAX_SEGS : nsegs;
    }
    for (s = 0; s < dones[i].nsegs; s++)
      for (j = 0; j < segs[s].length; j++)
        if (dir == DIR_B2H && !segs[s].bucket) img_give_up(&host_img, segs[s].addr + j);
    for (j = 0; j < buf_len; j++)
      if (dir == DIR_H2B) img_give_up(&buf_img, (uint64_t)buf_addr + j);

    /* every byte ahead of the first error is moved */
    if (!c->pi_en && first_err_lo > offset) {
      uint64_t ahead = first_err_lo - offset, k = 0;
      if (ahead > length) ahead = length;
      for (s = 0; s < dones[i].nsegs && k < ahead; s++)
        for (j = 0; j < segs[s].length && k < ahead; j++, k++) {
          if (segs[s].bucket) continue;
          if (dir == DIR_B2H)
            img_expect(&host_img, segs[s].addr + j, img_get(&buf_img, (uint64_t)buf_addr + k), id);
          else
            img_expect(&buf_img, (uint64_t)buf_addr + k, img_get(&host_img, segs[s].addr + j), id);
        }
    }
  } else {
    int s, kept = 0;
    uint64_t j, k = 0;
    dones[i].codes = 1 << XD_OK;
    if (dir == DIR_B2H) {
      for (s = 0; s < nsegs; s++)
        for (j = 0; j < segs[s].length; j++, k++)
          if (!segs[s].bucket) {
            img_expect(&host_img, segs[s].addr + j, host_bytes[k], id);
            c->expected_bytes++;
          }
    } else {
      for (j = 0; j < buf_len; j++) img_expect(&buf_img, (uint64_t)buf_addr + j, buf_bytes[j], id);
      c->expected_bytes += buf_len;
    }
    /* bit bucket bytes are never written, so only data segments wait for their writes */
    for (s = 0; s < nsegs; s++)
      if (!segs[s].bucket) segs[kept++] = segs[s];
    dones[i].nsegs = kept;
    note(cycle, "transfer tag %u dir %d offset %u length %u buf 0x%x in %d host segments", tag, dir, offset, length,
         buf_addr, nsegs);
  }
  free(host_bytes);
  free(buf_bytes);
}

static void stray(long long cycle, int source, unsigned tag, int func, int reason) {
  raise_event(cycle, EVT_STRAY, func, (tag & 0xFFF) | ((uint32_t)source << 12) | ((uint32_t)reason << 13));
}

static void xfer_completion(long long cycle, int source, const uint32_t *msg) {
  unsigned tag = (unsigned)bits(msg, 184, tag_w);
  uint32_t dw0 = (uint32_t)bits(msg, 47, 32), dw1 = (uint32_t)bits(msg, 15, 32);
  unsigned status = (unsigned)bits(msg, 0, 15);
  int id = tag_cmd[tag];
  cmd_t *c;
  if (id < 0 || !cmds[id].live || cmds[id].released) {
    stray(cycle, source, tag, 0, 0);
    return;
  }
  c = &cmds[id];
  if (c->source != source || !c->dispatched) {
    stray(cycle, source, tag, c->func, 0);
    return;
  }
  if (c->cpl) {
    stray(cycle, source, tag, c->func, 1);
    return;
  }
  c->cpl = 1;
  if (fns[c->func].crst || fns[c->func].flr) {
    c->discard = 1;
    c->released = 1;
    cmd_retire(id);
    return;
  }
  c->dw0 = dw0;
  c->dw1 = dw1;
  c->status = status;
  c->held = c->xfer_active;
  c->cpl_seq = cpl_seq_next[source]++;
  note(cycle, "completion tag %u cid %u status 0x%x%s", tag, c->cid, status, c->held ? " (held)" : "");
}

void ocn_model_xfer_msg(long long cycle, int source, const uint32_t *msg) {
  if (bits(msg, 184 + tag_w, 1))
    xfer_completion(cycle, source, msg);
  else
    xfer_request(cycle, source, msg);
}

static int bytes_written(image_t *img, uint64_t addr, uint64_t length) {
  uint64_t j;
  for (j = 0; j < length; j++) {
    page_t *p = img_page(img, addr + j, 0);
    unsigned o = (unsigned)((addr + j) & (PAGE_SIZE - 1));
    if (!p || !(p->flag[o] & (BF_WRITTEN | BF_DC))) return 0;
  }
  return 1;
}

void ocn_model_xfer_done(long long cycle, int source, const uint32_t *msg) {
  unsigned tag = (unsigned)bits(msg, 17, tag_w);
  int code = (int)bits(msg, 15, 2);
  unsigned status = (unsigned)bits(msg, 0, 15);
  int i, found = -1;
  done_t *d;
  for (i = 0; i < ndones; i++)
    if (dones[i].used && dones[i].source == source && dones[i].tag == tag) {
      if (dones[i].codes & (1 << code)) {
        found = i;
        break;
      }
      if (found < 0) found = i;
    }
  if (found < 0) {
    fail(cycle, "%s transfer done for tag %u code %d with no transfer request", source ? "firmware" : "back-end", tag,
         code);
    return;
  }
  d = &dones[found];
  d->used = 0;
  if (!(d->codes & (1 << code))) {
    fail(cycle, "%s transfer done for tag %u code %d status 0x%04x, expected code mask 0x%x", source ? "firmware" : "back-end",
         tag, code, status, d->codes);
    return;
  }
  if (code == XD_ERROR && !d->status_any && status != d->status)
    fail(cycle, "transfer done for tag %u status 0x%04x, expected 0x%04x", tag, status, d->status);
  if (code != XD_ERROR && status != 0) fail(cycle, "transfer done for tag %u code %d status 0x%04x, expected 0", tag, code, status);
  if (d->cmd >= 0 && code != XD_REJECT) cmds[d->cmd].xfer_active = 0;
  if (code == XD_OK && d->cmd >= 0) {
    cmd_t *c = &cmds[d->cmd];
    int s;
    if (d->dir == DIR_B2H) {
      for (s = 0; s < d->nsegs; s++)
        if (!bytes_written(&host_img, d->segs[s].addr, d->segs[s].length)) {
          fail(cycle, "transfer done OK for tag %u cid %u before its host bytes at 0x%llx were written", tag, c->cid,
               (unsigned long long)d->segs[s].addr);
          break;
        }
    } else if (!bytes_written(&buf_img, d->buf_addr, d->length)) {
      fail(cycle, "transfer done OK for tag %u cid %u before its buffer bytes at 0x%x were written", tag, c->cid,
           d->buf_addr);
    }
    if (c->pending_b > 0)
      fail(cycle, "transfer done OK for tag %u cid %u with %lld bytes still waiting for write responses", tag, c->cid,
           c->pending_b);
  }
  note(cycle, "done tag %u code %d", tag, code);
}

/* events in */

void ocn_model_evt(long long cycle, const uint32_t *msg) {
  int etype = (int)bits(msg, 32 + func_w, 3);
  int f = (int)bits(msg, 32, func_w);
  uint32_t info = (uint32_t)bits(msg, 0, 32);
  int i;
  for (i = 0; i < nevxs; i++)
    if (evxs[i].used && evxs[i].etype == etype && evxs[i].func == f && evxs[i].info == info) break;
  if (i == nevxs) {
    fail(cycle, "event type %d func %d info 0x%08x not expected", etype, f, info);
    return;
  }
  evxs[i].used = 0;
  fns[f].evt_seen[etype & 7]++;
  if (fns[f].evt_state[etype & 7] == ARM_UNKNOWN) fns[f].evt_state[etype & 7] = ARM_OFF;
  note(cycle, "event type %d func %d info 0x%x seen", etype, f, info);
  if (etype == EVT_CC_CHANGE && fns[f].rdy_pending && info == fns[f].enable_cc) {
    fns[f].rdy_pending = 0;
    fns[f].rdy = 1;
  }
  if (etype == EVT_RESET_DONE && fns[f].crst) {
    int flr = fns[f].flr;
    if (!flr) reset_view_end(cycle, f);
    crst_end(cycle, f);
    if (flr) func_drain_start(cycle, f);
  }
  if (etype == EVT_FATAL) fns[f].cfs_pending = 0;
}

/* host and buffer write bursts */

static int find_cq_slot(uint64_t addr) {
  int q;
  for (q = 0; q < NQ; q++) {
    cq_t *c = &cqs[q];
    if (c->exists && addr >= c->base && addr < c->base + 16ull * c->size) return q;
  }
  return -1;
}

static int find_vector(int f, uint64_t addr, uint32_t data) {
  unsigned v;
  fn_t *fn = &fns[f];
  for (v = 0; v < fn->vcount && fn->vbase + v < NV; v++) {
    vec_t *e = &vecs[fn->vbase + v];
    if ((e->addr_lo | ((uint64_t)e->addr_hi << 32)) == addr && e->data == data) return (int)(fn->vbase + v);
  }
  return -1;
}

static int strobe_count(const uint32_t *strb, int *first) {
  int n = 0, b;
  *first = -1;
  for (b = 0; b < 32; b++)
    if ((strb[0] >> b) & 1) {
      if (*first < 0) *first = b;
      n++;
    }
  return n;
}

static uint8_t beat_byte(const uint32_t *data, int b) { return (uint8_t)(data[b >> 2] >> ((b & 3) * 8)); }

static void cqe_write(long long cycle, burst_t *bu, int q, uint64_t addr, const uint32_t *data, int first) {
  cq_t *cq = &cqs[q];
  uint8_t e[16];
  unsigned slot, sqhd, sqid, cid, phase, status, occupancy;
  uint32_t dw0, dw1;
  int b, id, best = -1;
  cmd_t *c;
  for (b = 0; b < 16; b++) e[b] = beat_byte(data, first + b);
  slot = (unsigned)((addr - cq->base) / 16);
  dw0 = le32(e);
  dw1 = le32(e + 4);
  sqhd = (unsigned)e[8] | ((unsigned)e[9] << 8);
  sqid = (unsigned)e[10] | ((unsigned)e[11] << 8);
  cid = (unsigned)e[12] | ((unsigned)e[13] << 8);
  phase = e[14] & 1;
  status = (((unsigned)e[15] << 8) | e[14]) >> 1;
  bu->kind = BK_CQE;
  bu->addr = addr;
  bu->cq = q;
  bu->cmd = -1;
  bu->func = cq->func;

  note(cycle, "CQE func %d cq %u slot %u sqid %u cid %u sqhd %u phase %u status 0x%x dw0 0x%x", cq->func, cq->qid,
       slot, sqid, cid, sqhd, phase, status, dw0);
  if (slot != cq->tail) fail(cycle, "CQE to func %d cq %u slot %u, expected the tail slot %u", cq->func, cq->qid, slot, cq->tail);
  if (bu->func != cq->func) fail(cycle, "CQE to func %d cq %u carries AWUSER %d", cq->func, cq->qid, bu->func);
  occupancy = (cq->tail + cq->size - cq->head) % cq->size;
  if (occupancy >= cq->size - 1)
    fail(cycle, "CQE to func %d cq %u slot %u while the CQ is full (head %u)", cq->func, cq->qid, slot, cq->head);
  if (phase != (unsigned)cq->phase)
    fail(cycle, "CQE to func %d cq %u slot %u phase %u, expected %d", cq->func, cq->qid, slot, phase, cq->phase);

  for (id = cq->first_cmd; id >= 0; id = cmds[id].next_cq) {
    c = &cmds[id];
    if (c->cqe_seen || c->sqid != sqid || c->cid != cid) continue;
    if (!(c->cpl || c->hw_status >= 0 || c->alt_status >= 0)) continue;
    if (best < 0 || c->upos < cmds[best].upos) best = id;
  }
  if (best < 0) {
    fail(cycle, "CQE to func %d cq %u for sqid %u cid %u matches no completed command", cq->func, cq->qid, sqid, cid);
  } else {
    unsigned want;
    int abort_ok;
    c = &cmds[best];
    bu->cmd = best;
    c->cqe_seen = 1;
    if (c->cpl) {
      want = c->xfer_err >= 0 ? (unsigned)c->xfer_err : c->status;
      if (dw0 != c->dw0 || dw1 != c->dw1)
        fail(cycle, "CQE cid %u dw0 0x%x dw1 0x%x, expected 0x%x 0x%x", cid, dw0, dw1, c->dw0, c->dw1);
    } else {
      want = c->hw_status >= 0 ? (unsigned)c->hw_status : (unsigned)c->alt_status;
      if (dw0 != 0 || dw1 != 0) fail(cycle, "CQE cid %u dw0 0x%x dw1 0x%x, expected 0 for a hardware status", cid, dw0, dw1);
    }
    /* A delete sets the alternative to SQ deletion, but a command whose abort
       is pending or answered CR_ABORTED may have passed the checks before it. */
    abort_ok = (c->abortable || c->must_abort) && status == mk_status(0, SC_ABORT_REQ);
    if (status != want && !(c->alt_status >= 0 && status == (unsigned)c->alt_status) && !abort_ok)
      fail(cycle, "CQE func %d sqid %u cid %u status 0x%04x, expected 0x%04x", cq->func, sqid, cid, status, want);
    if (c->abort_ctl >= 0) abort_settled(best, status == mk_status(0, SC_ABORT_REQ));
    if (c->must_abort && status != mk_status(0, SC_ABORT_REQ))
      fail(cycle, "CQE func %d sqid %u cid %u status 0x%04x after its abort was answered CR_ABORTED", cq->func, sqid,
           cid, status);

    /* data before the CQE */
    if (c->pending_b > 0 || c->acked < c->expected_bytes)
      fail(cycle, "CQE cid %u issued with %lld of %lld data bytes acknowledged", cid, c->acked, c->expected_bytes);
    if (c->last_b_cycle >= bu->aw_cycle)
      fail(cycle, "CQE cid %u AW at cycle %lld does not follow its last data write response at %lld", cid,
           bu->aw_cycle, c->last_b_cycle);

    /* sq head */
    {
      sq_t *s = &sqs[c->sq];
      uint64_t lo = c->upos + 1 > s->last_sqhd ? c->upos + 1 : s->last_sqhd;
      uint64_t u = lo + (sqhd + s->size - (unsigned)(lo % s->size)) % s->size;
      if (sqhd >= s->size || u > s->posted)
        fail(cycle, "CQE cid %u SQHD %u outside the range from position %u plus one to the tail %u (last SQHD %u)",
             cid, sqhd, c->pos, s->tail, (unsigned)(s->last_sqhd % s->size));
      else
        s->last_sqhd = u;
    }

    /* completions of one source in message order */
    if (c->cpl && !c->held) {
      int other;
      for (other = cq->first_cmd; other >= 0; other = cmds[other].next_cq) {
        cmd_t *o = &cmds[other];
        if (o == c || o->cqe_seen || !o->cpl || o->held || o->source != c->source) continue;
        if (o->cpl_seq < c->cpl_seq)
          fail(cycle, "CQE cid %u overtakes cid %u, completed earlier by the same source", cid, o->cid);
      }
    }
  }

  for (b = 0; b < 16; b++) img_sw_write(&host_img, addr + (uint64_t)b, e[b]);
  cq->tail = (cq->tail + 1) % cq->size;
  if (cq->tail == 0) cq->phase ^= 1;
  occupancy = (cq->tail + cq->size - cq->head) % cq->size;
  if (occupancy > cq->peak) cq->peak = occupancy;
}

static void msix_write_seen(long long cycle, burst_t *bu, int gv, uint64_t addr, uint32_t data) {
  vec_t *v = &vecs[gv];
  int i, before = 0;
  bu->kind = BK_MSIX;
  bu->gv = gv;
  bu->addr = addr;
  if (v->mask_owed > 0) {
    wport_t *w = &wport[bu->seq & (NBURST - 1)];
    int known = w->used && w->seq == bu->seq;
    long long offered = known ? w->offered : bu->aw_cycle;
    if (offered <= v->mask_issue ||
        level_held(v, known ? w->aw_index : aw_total, known ? w->idle_before : aw_idle_last, bu->aw_cycle)) {
      if (v->mask_then_pba) v->mask_held_after++;
      v->mask_owed--;
      v->fires = (fire_t *)grow(v->fires, &v->capfires, v->nfires + 1, sizeof(fire_t));
      v->fires[v->nfires].cycle = v->fires[v->nfires].from = bu->aw_cycle - 1;
      v->fires[v->nfires].due = -1;
      v->nfires++;
    } else {
      vec_mask_settle(cycle, gv, 1);
    }
  }
  for (i = 0; i < v->nfires; i++)
    if (v->fires[i].cycle < bu->aw_cycle) before++;
  note(cycle, "MSI-X vector %d address 0x%llx data 0x%x", gv, (unsigned long long)addr, data);
  if (before <= v->sent && v->timing && !v->approx) {
    if (bu->aw_cycle < v->t_lo)
      fail(cycle, "MSI-X write for vector %d at cycle %lld, before its aggregation time can run out at %lld", gv,
           bu->aw_cycle, v->t_lo);
    else if (bu->aw_cycle > v->t_hi + FIRE_SLACK && !write_hold_within(v->t_start, bu->aw_cycle))
      fail(cycle,
           "MSI-X write for vector %d at cycle %lld, after its aggregation time ran out at %lld (first CQE at %lld, "
           "writes last held off at %lld)",
           gv, bu->aw_cycle, v->t_hi, v->t_start, write_hold_last(bu->aw_cycle));
    timer_fired(v->t_lo, bu->func, gv);
    v->fires[v->nfires - 1].due = -1;
    before++;
  } else if (before <= v->sent && v->approx) {
    vec_fire_due(bu->aw_cycle - 1, bu->func, gv, bu->aw_cycle, -1);
    before++;
  }
  if (before <= v->sent)
    fail(cycle, "MSI-X write for vector %d (AW at cycle %lld) without a CQE write response or unmask before it "
         "(%d sent, %d due)",
         gv, bu->aw_cycle, v->sent, before);
  else if (!v->approx && v->fires[v->sent].due >= 0 && bu->aw_cycle > v->fires[v->sent].due &&
           !write_hold_within(v->fires[v->sent].from, bu->aw_cycle))
    fail(cycle,
         "MSI-X write for vector %d at cycle %lld, later than cycle %lld for its firing at %lld (writes last held off "
         "at %lld, %d host writes and %d MSI-X writes outstanding now)",
         gv, bu->aw_cycle, v->fires[v->sent].due, v->fires[v->sent].cycle, write_hold_last(bu->aw_cycle), writes_out,
         msix_out);
  v->sent++;
  for (i = 0; i < 4; i++) img_sw_write(&host_img, addr + (uint64_t)i, (uint8_t)(data >> (8 * i)));
}

static burst_t *burst_at(burst_t *table, int seq, int create) {
  burst_t *bu = &table[seq & (NBURST - 1)];
  if (create && (!bu->used || bu->seq != seq)) {
    memset(bu, 0, sizeof *bu);
    bu->used = 1;
    bu->seq = seq;
    bu->cmd = -1;
    bu->cq = -1;
    bu->gv = -1;
  }
  return bu->used && bu->seq == seq ? bu : NULL;
}

static void data_beat(long long cycle, image_t *img, const char *name, burst_t *bu, uint64_t addr,
                      const uint32_t *data, const uint32_t *strb) {
  int b;
  for (b = 0; b < 32; b++) {
    uint64_t a = (addr & ~31ull) + (uint64_t)b;
    page_t *p;
    unsigned o;
    uint8_t value;
    if (!((strb[0] >> b) & 1)) continue;
    value = beat_byte(data, b);
    p = img_page(img, a, 0);
    o = (unsigned)(a & (PAGE_SIZE - 1));
    if (!p || !(p->flag[o] & (BF_DUT | BF_DC))) {
      if (bu->kind != BK_BAD)
        fail(cycle, "%s write to 0x%llx (value 0x%02x) is not part of any expected transfer", name,
             (unsigned long long)a, value);
      bu->kind = BK_BAD;
      continue;
    }
    if (p->flag[o] & BF_WRITTEN) {
      if (bu->kind != BK_BAD) fail(cycle, "%s byte 0x%llx written twice", name, (unsigned long long)a);
      bu->kind = BK_BAD;
    }
    p->flag[o] |= BF_WRITTEN;
    if (p->flag[o] & BF_DC) {
      p->data[o] = value;
      continue;
    }
    if (p->data[o] != value) {
      if (bu->kind != BK_BAD)
        fail(cycle, "%s byte 0x%llx written 0x%02x, expected 0x%02x (cid %u)", name, (unsigned long long)a, value,
             p->data[o], p->owner[o] >= 0 ? cmds[p->owner[o]].cid : 0);
      bu->kind = BK_BAD;
    }
    if (p->owner[o] >= 0) {
      if (bu->cmd < 0) bu->cmd = p->owner[o];
      if (bu->cmd != p->owner[o] && bu->kind != BK_BAD) {
        fail(cycle, "%s burst at 0x%llx carries bytes of two commands", name, (unsigned long long)bu->addr);
        bu->kind = BK_BAD;
      }
      if (bu->cmd == p->owner[o]) bu->bytes++;
      if (bu->func >= 0 && bu->func != cmds[p->owner[o]].func && bu->kind != BK_BAD) {
        fail(cycle, "host write at 0x%llx for func %d carries AWUSER %d", (unsigned long long)bu->addr,
             cmds[p->owner[o]].func, bu->func);
        bu->kind = BK_BAD;
      }
    }
  }
}

/* data and CQE writes of a function in reset are only those in the AW register at the start */
static void late_write(long long cycle, int func, long long aw_cycle, uint64_t addr) {
  fn_t *fn;
  if (func < 0 || func >= NF) return;
  fn = &fns[func];
  if (!(fn->crst || fn->flr) || aw_cycle <= fn->drain_start + DRAIN_START_CYCLES) return;
  if (++fn->late_writes > DRAIN_QUEUED_WRITES)
    fail(cycle, "host write to 0x%llx for func %d issued at cycle %lld, write %d after its %s started at %lld",
         (unsigned long long)addr, func, aw_cycle, fn->late_writes, fn->flr ? "FLR" : "controller reset",
         fn->drain_start);
}

static void host_wbeat_check(long long cycle, int seq, long long aw_cycle, long long addr, int func,
                             const uint32_t *data, const uint32_t *strb, int last) {
  burst_t *bu = burst_at(host_bursts, seq, 0);
  int first, n;
  if (!bu) {
    bu = burst_at(host_bursts, seq, 1);
    bu->aw_cycle = aw_cycle;
    bu->addr = (uint64_t)addr;
    bu->func = func;
    n = strobe_count(strb, &first);
    if (last && n == 16 && first >= 0 && (first & 15) == 0) {
      int q = find_cq_slot((uint64_t)(addr & ~31ll) + (uint64_t)first);
      if (q >= 0 && ((uint64_t)(addr & ~31ll) + (uint64_t)first - cqs[q].base) % 16 == 0) {
        late_write(cycle, func, aw_cycle, (uint64_t)addr);
        cqe_write(cycle, bu, q, (uint64_t)(addr & ~31ll) + (uint64_t)first, data, first);
        return;
      }
    }
    if (last && n == 4 && first >= 0 && (first & 3) == 0) {
      uint64_t a = (uint64_t)(addr & ~31ll) + (uint64_t)first;
      uint32_t value = (uint32_t)beat_byte(data, first) | ((uint32_t)beat_byte(data, first + 1) << 8) |
                       ((uint32_t)beat_byte(data, first + 2) << 16) | ((uint32_t)beat_byte(data, first + 3) << 24);
      int gv = find_vector(func, a, value);
      if (gv >= 0) {
        msix_write_seen(cycle, bu, gv, a, value);
        return;
      }
    }
    bu->kind = BK_DATA;
    late_write(cycle, func, aw_cycle, (uint64_t)addr);
  }
  bu->nbeats++;
  if (bu->kind == BK_DATA || bu->kind == BK_BAD) {
    long long before = bu->bytes;
    data_beat(cycle, &host_img, "host", bu, (uint64_t)addr, data, strb);
    if (bu->cmd >= 0) cmds[bu->cmd].pending_b += bu->bytes - before;
  }
  (void)last;
}

void ocn_model_host_wbeat(long long cycle, int seq, long long aw_cycle, long long addr, int func,
                          const uint32_t *data, const uint32_t *strb, int last) {
  burst_t *bu;
  host_wbeat_check(cycle, seq, aw_cycle, addr, func, data, strb, last);
  bu = burst_at(host_bursts, seq, 0);
  wport_beat(seq, bu ? bu->kind : BK_DATA, last);
}

/* a CQE write's response, taken after those of every earlier CQE write */
static void cqe_b_taken(long long cycle, int seq) {
  burst_t *bu = burst_at(host_bursts, seq, 0);
  if (!bu || bu->kind != BK_CQE) return;
  bu->used = 0;
  if (bu->cmd >= 0) {
    cmds[bu->cmd].released = 1;
    cmd_retire(bu->cmd);
  }
  if (bu->b_resp != 0) {
    int b;
    for (b = 0; b < 16; b++) img_dont_care(&host_img, bu->addr + (uint64_t)b);
    fns[bu->func].cfs = 1;
    fns[bu->func].cfs_pending = 1;
    raise_event(cycle, EVT_FATAL, bu->func, 2u | ((cqs[bu->cq].qid & 0xFFFu) << 16));
  } else if (cqs[bu->cq].exists) {
    cqe_posted(cycle, bu->cq);
  }
}

void ocn_model_host_b(long long cycle, int seq, int resp) {
  burst_t *bu = burst_at(host_bursts, seq, 0);
  if (bu && bu->kind == BK_CQE) bu->b_resp = resp;
  if (wport_b(cycle, seq) && bu && bu->kind == BK_CQE) return;
  if (!bu) return;
  if (bu->kind == BK_CQE) {
    cqe_b_taken(cycle, seq);
    return;
  }
  bu->used = 0;
  switch (bu->kind) {
    case BK_DATA:
      if (bu->cmd >= 0) {
        cmd_t *c = &cmds[bu->cmd];
        c->pending_b -= bu->bytes;
        c->acked += bu->bytes;
        if (cycle > c->last_b_cycle) c->last_b_cycle = cycle;
      }
      break;
    case BK_MSIX:
      if (resp != 0) {
        int f = bu->func, b;
        for (b = 0; b < 4; b++) img_dont_care(&host_img, bu->addr + (uint64_t)b);
        raise_event(cycle, EVT_MSIX_ERR, f, (uint32_t)(bu->gv - (int)fns[f].vbase) & 0x3FFu);
      }
      break;
    default:
      break;
  }
}

void ocn_model_buf_wbeat(long long cycle, int seq, long long aw_cycle, long long addr, const uint32_t *data,
                         const uint32_t *strb, int last) {
  burst_t *bu = burst_at(buf_bursts, seq, 0);
  long long before;
  if (!bu) {
    bu = burst_at(buf_bursts, seq, 1);
    bu->aw_cycle = aw_cycle;
    bu->addr = (uint64_t)addr;
    bu->kind = BK_DATA;
    bu->func = -1;
  }
  bu->nbeats++;
  before = bu->bytes;
  data_beat(cycle, &buf_img, "buffer", bu, (uint64_t)addr, data, strb);
  if (bu->cmd >= 0) cmds[bu->cmd].pending_b += bu->bytes - before;
  (void)last;
}

void ocn_model_buf_b(long long cycle, int seq, int resp) {
  burst_t *bu = burst_at(buf_bursts, seq, 0);
  (void)resp;
  if (!bu) return;
  bu->used = 0;
  if (bu->cmd >= 0) {
    cmd_t *c = &cmds[bu->cmd];
    c->pending_b -= bu->bytes;
    c->acked += bu->bytes;
    if (cycle > c->last_b_cycle) c->last_b_cycle = cycle;
  }
}

/* quiescence and final checks */

static char pending_buf[600];

static void pending_add(int *n, const char *fmt, ...) {
  va_list args;
  size_t len = strlen(pending_buf);
  (*n)++;
  if (*n > 4 || len > sizeof pending_buf - 120) return;
  if (len) {
    strcat(pending_buf, "; ");
    len += 2;
  }
  va_start(args, fmt);
  vsnprintf(pending_buf + len, sizeof pending_buf - len, fmt, args);
  va_end(args);
}

int ocn_model_pending(void) {
  int n = 0, i, f;
  pending_buf[0] = 0;
  for (i = 0; i < ncmds; i++) {
    cmd_t *c = &cmds[i];
    if (!c->live || c->optional) continue;
    if (!c->cqe_seen)
      pending_add(&n, "func %d sqid %u cid %u has no CQE (%s)", c->func, c->sqid, c->cid,
                  c->cpl ? "completed" : c->hw_status >= 0 ? "hardware status" : c->dispatched ? "dispatched" : "not dispatched");
    else if (!c->released)
      pending_add(&n, "func %d sqid %u cid %u CQE without write response", c->func, c->sqid, c->cid);
  }
  for (i = 0; i < ndones; i++)
    if (dones[i].used) pending_add(&n, "transfer done for tag %u outstanding", dones[i].tag);
  for (i = 0; i < nctlxs; i++)
    if (ctlxs[i].used) pending_add(&n, "control op %d func %d unanswered", ctlxs[i].op, ctlxs[i].func);
  for (i = 0; i < nevxs; i++)
    if (evxs[i].used && evxs[i].required)
      pending_add(&n, "event type %d func %d info 0x%x not seen", evxs[i].etype, evxs[i].func, evxs[i].info);
  for (i = 0; i < NV; i++) {
    if (vecs[i].mask_then_pba) vec_mask_settle(0, i, 0);
    if (vecs[i].mask_then_pba && vecs[i].mask_held_after == 0)
      pending_add(&n, "vector %d owes the MSI-X write of its PBA bit after an unmask", i);
    else if (!vecs[i].approx && vecs[i].sent < vecs[i].nfires)
      pending_add(&n, "vector %d has %d MSI-X writes due, %d sent", i, vecs[i].nfires, vecs[i].sent);
    else if (!vecs[i].approx && vecs[i].timing)
      pending_add(&n, "vector %d aggregation timer running, latest expiry at cycle %lld", i, vecs[i].t_hi);
  }
  for (f = 0; f < NF; f++) {
    if (fns[f].flush_adm > 0) pending_add(&n, "admin flush marker of func %d not seen", f);
    if (fns[f].flush_be > 0) pending_add(&n, "back-end flush marker of func %d not seen", f);
    if (fns[f].crst) pending_add(&n, "controller reset of func %d not done", f);
  }
  return n;
}

const char *ocn_model_pending_text(void) { return pending_buf; }

static void final_image(image_t *img, const char *name) {
  int h, reported = 0;
  unsigned o;
  for (h = 0; h < NBUCKET; h++) {
    page_t *p;
    for (p = img->bucket[h]; p; p = p->next)
      for (o = 0; o < PAGE_SIZE; o++) {
        uint8_t fl = p->flag[o];
        if ((fl & BF_DUT) && !(fl & BF_WRITTEN) && !reported) {
          fail(-1, "%s byte 0x%llx was never written by the block (expected 0x%02x)", name,
               (unsigned long long)((p->key << PAGE_BITS) + o), p->data[o]);
          reported = 1;
        }
        if ((fl & BF_DEF) && !(fl & (BF_SEEN | BF_DC)) && p->data[o] != 0 && !reported) {
          fail(-1, "%s byte 0x%llx missing from the testbench memory (expected 0x%02x)", name,
               (unsigned long long)((p->key << PAGE_BITS) + o), p->data[o]);
          reported = 1;
        }
        p->flag[o] &= (uint8_t)~BF_SEEN;
      }
  }
}

int ocn_model_final(void) {
  int i;
  if (ocn_model_pending() > 0) fail(-1, "work outstanding at the end: %s", pending_buf);
  for (i = 0; i < NV; i++) {
    vec_t *v = &vecs[i];
    if (v->approx) continue;
    if (v->sent != v->nfires) fail(-1, "vector %d sent %d MSI-X writes, expected %d", i, v->sent, v->nfires);
  }
  final_image(&host_img, "host");
  final_image(&buf_img, "buffer");
  return error_count;
}

/* queries */

int ocn_model_csts(int func) { return fns[func].rdy | (fns[func].cfs << 1) | (fns[func].shst << 2); }

static int gvec(int func, int vector) {
  if (vector < 0 || (unsigned)vector >= fns[func].vcount) return -1;
  return (int)fns[func].vbase + vector;
}

int ocn_model_msix_sent(int func, int vector) {
  int gv = gvec(func, vector);
  return gv < 0 ? 0 : vecs[gv].sent;
}

int ocn_model_msix_expected(int func, int vector) {
  int gv = gvec(func, vector);
  return gv < 0 ? 0 : vecs[gv].nfires;
}

int ocn_model_pba(int func, int vector) {
  int gv = gvec(func, vector);
  return gv < 0 ? 0 : vecs[gv].pending;
}

int ocn_model_events_seen(int func, int etype) { return fns[func].evt_seen[etype & 7]; }

int ocn_model_cq_peak(int func, int qid) {
  int q = local_qidx(func, (unsigned)qid);
  return q < 0 ? 0 : (int)cqs[q].peak;
}
