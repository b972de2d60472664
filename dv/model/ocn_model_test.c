#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ocn_model.h"

/* the memory a testbench would hold, so the final image check has something to walk */

#define MEM_SLOTS (1u << 20)

typedef struct {
  uint64_t addr;
  int used;
  uint8_t value;
} cell_t;

static cell_t *host_mem;
static cell_t *buf_mem;

static cell_t *mem_cell(cell_t *mem, uint64_t addr) {
  uint32_t h = (uint32_t)((addr * 0x9E3779B97F4A7C15ull) >> 44) & (MEM_SLOTS - 1);
  while (mem[h].used && mem[h].addr != addr) h = (h + 1) & (MEM_SLOTS - 1);
  return &mem[h];
}

static void mem_put(cell_t *mem, uint64_t addr, uint8_t value) {
  cell_t *c = mem_cell(mem, addr);
  c->used = 1;
  c->addr = addr;
  c->value = value;
}

static uint8_t mem_get(cell_t *mem, uint64_t addr) {
  cell_t *c = mem_cell(mem, addr);
  return c->used ? c->value : 0;
}

/* packing */

static void setbits(uint32_t *w, int lo, int width, uint64_t value) {
  int i;
  for (i = 0; i < width; i++) {
    int b = lo + i;
    if ((value >> i) & 1)
      w[b >> 5] |= 1u << (b & 31);
    else
      w[b >> 5] &= ~(1u << (b & 31));
  }
}

static void set_sqe(uint32_t *w, uint64_t addr) {
  int k;
  for (k = 0; k < 64; k++) setbits(w, 8 * k, 8, mem_get(host_mem, addr + (uint64_t)k));
}

/* case reader */

static long long cycle;
static int line_no;
static const char *case_name;
static int failures;

static void case_fail(const char *fmt, const char *arg) {
  printf("%s:%d: ", case_name, line_no);
  printf(fmt, arg);
  printf("\n");
  failures++;
}

static uint64_t num(const char *s) { return strtoull(s, NULL, 0); }

static uint64_t keyval(char **tok, int ntok, const char *key, uint64_t dflt) {
  int i;
  size_t n = strlen(key);
  for (i = 0; i < ntok; i++)
    if (strncmp(tok[i], key, n) == 0 && tok[i][n] == '=') return num(tok[i] + n + 1);
  return dflt;
}

static void host_sw(uint64_t addr, uint8_t value) {
  mem_put(host_mem, addr, value);
  ocn_model_host_sw_write((long long)addr, value);
}

static void buf_sw(uint64_t addr, uint8_t value) {
  mem_put(buf_mem, addr, value);
  ocn_model_buf_sw_write((long long)addr, value);
}

static uint8_t pattern(uint64_t addr, unsigned seed) { return (uint8_t)((addr * 7u) ^ (addr >> 8) ^ seed); }

/* one write burst of the block, split into 32-byte beats */
static void block_write(int host, int seq, uint64_t addr, uint32_t length, const uint8_t *bytes, int func) {
  uint64_t pos = addr, end = addr + length;
  long long aw = cycle;
  while (pos < end) {
    uint32_t data[8], strb[1];
    uint64_t beat = pos & ~31ull;
    int b;
    memset(data, 0, sizeof data);
    strb[0] = 0;
    for (b = 0; b < 32; b++) {
      uint64_t a = beat + (uint64_t)b;
      if (a < pos || a >= end) continue;
      strb[0] |= 1u << b;
      data[b >> 2] |= (uint32_t)bytes[a - addr] << ((b & 3) * 8);
      mem_put(host ? host_mem : buf_mem, a, bytes[a - addr]);
    }
    pos = beat + 32;
    cycle++;
    if (host)
      ocn_model_host_wbeat(cycle, seq, aw, (long long)beat, func, data, strb, pos >= end);
    else
      ocn_model_buf_wbeat(cycle, seq, aw, (long long)beat, data, strb, pos >= end);
  }
}

static int check_errors(void) {
  int n = ocn_model_error_count(), i;
  for (i = 0; i < n && i < 8; i++) printf("%s:%d: model: %s\n", case_name, line_no, ocn_model_error(i));
  return n;
}

static int run_line(char **tok, int ntok) {
  const char *op = tok[0];
  cycle++;

  if (!strcmp(op, "init")) {
    ocn_model_init(ntok > 1 ? (int)num(tok[1]) : 1, ntok > 2 ? (int)num(tok[2]) : 1, ntok > 3 ? (int)num(tok[3]) : 1);
    memset(host_mem, 0, MEM_SLOTS * sizeof(cell_t));
    memset(buf_mem, 0, MEM_SLOTS * sizeof(cell_t));
    cycle = 0;
  } else if (!strcmp(op, "verbose")) {
    ocn_model_set_verbose((int)num(tok[1]));
  } else if (!strcmp(op, "wait")) {
    cycle += (long long)num(tok[1]);
  } else if (!strcmp(op, "hold") || !strcmp(op, "tick")) {
    /* hold: a cycle with AWVALID high and AWREADY low, tick: one without */
    ocn_model_host_cycle(cycle, op[0] == 'h');
  } else if (!strcmp(op, "aw")) {
    /* aw SEQ BEATS: the AW handshake of a host write, whose beats follow by hwr, cqe or msix */
    ocn_model_host_aw(cycle, (int)num(tok[1]), (int)num(tok[2]));
  } else if (!strcmp(op, "levels")) {
    ocn_model_levels(cycle, (long long)num(tok[1]), (long long)num(tok[2]));
  } else if (!strcmp(op, "host64")) {
    uint64_t a = num(tok[1]), v = num(tok[2]);
    int i;
    for (i = 0; i < 8; i++) host_sw(a + (uint64_t)i, (uint8_t)(v >> (8 * i)));
  } else if (!strcmp(op, "hostfill") || !strcmp(op, "buffill")) {
    uint64_t a = num(tok[1]), n = num(tok[2]), i;
    unsigned seed = (unsigned)num(tok[3]);
    for (i = 0; i < n; i++) {
      if (op[0] == 'h')
        host_sw(a + i, pattern(a + i, seed));
      else
        buf_sw(a + i, pattern(a + i, seed));
    }
  } else if (!strcmp(op, "hosterr")) {
    ocn_model_host_error_range((long long)num(tok[1]), (long long)num(tok[2]), (int)num(tok[3]), (int)num(tok[4]));
  } else if (!strcmp(op, "prp")) {
    /* prp PRP1 PRP2 MPS HOST_LEN OFFSET LENGTH then seg ADDR LEN ... or status VALUE */
    ocn_seg_t segs[64];
    int nsegs = 0, status, i, want_n = 0, want_status = 0;
    uint64_t want_addr[64], want_len[64];
    status = ocn_model_prp_walk(num(tok[1]), num(tok[2]), (unsigned)num(tok[3]), (uint32_t)num(tok[4]),
                                (uint32_t)num(tok[5]), (uint32_t)num(tok[6]), segs, 64, &nsegs);
    for (i = 7; i < ntok; i++) {
      if (!strcmp(tok[i], "seg") && i + 2 < ntok) {
        want_addr[want_n] = num(tok[i + 1]);
        want_len[want_n] = num(tok[i + 2]);
        want_n++;
        i += 2;
      } else if (!strcmp(tok[i], "status") && i + 1 < ntok) {
        want_status = (int)num(tok[i + 1]);
        i++;
      }
    }
    if (status != want_status) {
      char text[64];
      snprintf(text, sizeof text, "0x%x, expected 0x%x", status, want_status);
      case_fail("prp walk status %s", text);
    } else if (!status) {
      if (nsegs != want_n) {
        char text[64];
        snprintf(text, sizeof text, "%d, expected %d", nsegs, want_n);
        case_fail("prp walk gave %s segments", text);
      } else {
        for (i = 0; i < nsegs; i++)
          if (segs[i].addr != want_addr[i] || segs[i].length != want_len[i]) {
            char text[120];
            snprintf(text, sizeof text, "%d is 0x%llx+%u, expected 0x%llx+%llu", i, (unsigned long long)segs[i].addr,
                     segs[i].length, (unsigned long long)want_addr[i], (unsigned long long)want_len[i]);
            case_fail("prp walk segment %s", text);
          }
      }
    }
  } else if (!strcmp(op, "sgl")) {
    /* sgl SGL1_ADDR B2H OFFSET LENGTH STATUS: SGL1 is read from the host image */
    static ocn_seg_t segs[4096];
    uint8_t sgl1[16];
    int nsegs = 0, status, i;
    for (i = 0; i < 16; i++) sgl1[i] = (uint8_t)ocn_model_host_peek((long long)(num(tok[1]) + (uint64_t)i));
    status = ocn_model_sgl_walk(sgl1, (int)num(tok[2]), (uint32_t)num(tok[3]), (uint32_t)num(tok[4]), segs, 4096,
                                &nsegs);
    if (status != (int)num(tok[5])) {
      char text[64];
      snprintf(text, sizeof text, "0x%x, expected 0x%x", status, (int)num(tok[5]));
      case_fail("sgl walk status %s", text);
    }
  } else if (!strcmp(op, "bar_w32")) {
    unsigned f = (unsigned)num(tok[1]), off = (unsigned)num(tok[2]);
    uint64_t v = num(tok[3]);
    int addr = (int)((f << 16) | (off & ~7u));
    if (off & 4)
      ocn_model_bar_write(cycle, addr, (long long)(v << 32), 0xF0);
    else
      ocn_model_bar_write(cycle, addr, (long long)v, 0x0F);
  } else if (!strcmp(op, "bar_w64")) {
    unsigned f = (unsigned)num(tok[1]), off = (unsigned)num(tok[2]);
    ocn_model_bar_write(cycle, (int)((f << 16) | off), (long long)num(tok[3]), 0xFF);
  } else if (!strcmp(op, "bar_r64")) {
    /* bar_r64 F OFFSET VALUE [AGE]: a read whose AR handshake was AGE cycles ago */
    unsigned f = (unsigned)num(tok[1]), off = (unsigned)num(tok[2]);
    long long taken = ntok > 4 ? cycle - (long long)num(tok[4]) : cycle;
    ocn_model_bar_read_at(cycle, taken, (int)((f << 16) | off), (long long)num(tok[3]));
  } else if (!strcmp(op, "ctl")) {
    uint32_t w[5] = {0, 0, 0, 0, 0};
    setbits(w, 150, 5, num(tok[1]));
    setbits(w, 144, 6, num(tok[2]));
    setbits(w, 128, 16, num(tok[3]));
    setbits(w, 64, 64, ntok > 4 ? num(tok[4]) : 0);
    setbits(w, 0, 64, ntok > 5 ? num(tok[5]) : 0);
    ocn_model_ctl_req(cycle, w);
  } else if (!strcmp(op, "ctl_rsp")) {
    uint32_t w[2] = {0, 0};
    setbits(w, 57, 5, num(tok[1]));
    setbits(w, 51, 6, num(tok[2]));
    setbits(w, 35, 16, num(tok[3]));
    setbits(w, 32, 3, num(tok[4]));
    ocn_model_ctl_rsp(cycle, w);
  } else if (!strcmp(op, "sqe")) {
    uint64_t a = num(tok[1]);
    uint8_t e[64];
    uint32_t dw[16];
    int i;
    memset(dw, 0, sizeof dw);
    dw[0] = (uint32_t)(keyval(tok, ntok, "opcode", 0) | (keyval(tok, ntok, "psdt", 0) << 14) |
                       (keyval(tok, ntok, "cid", 0) << 16));
    dw[1] = (uint32_t)keyval(tok, ntok, "nsid", 0);
    dw[6] = (uint32_t)keyval(tok, ntok, "prp1", 0);
    dw[7] = (uint32_t)(keyval(tok, ntok, "prp1", 0) >> 32);
    dw[8] = (uint32_t)keyval(tok, ntok, "prp2", 0);
    dw[9] = (uint32_t)(keyval(tok, ntok, "prp2", 0) >> 32);
    for (i = 10; i < 16; i++) {
      char key[8];
      snprintf(key, sizeof key, "cdw%d", i);
      dw[i] = (uint32_t)keyval(tok, ntok, key, 0);
    }
    for (i = 0; i < 64; i++) e[i] = (uint8_t)(dw[i / 4] >> (8 * (i % 4)));
    for (i = 0; i < 64; i++) host_sw(a + (uint64_t)i, e[i]);
  } else if (!strcmp(op, "adm")) {
    uint32_t w[17];
    memset(w, 0, sizeof w);
    setbits(w, 524, 6, num(tok[1]));
    setbits(w, 512, 12, num(tok[2]));
    set_sqe(w, num(tok[3]));
    ocn_model_adm_cmd(cycle, w);
  } else if (!strcmp(op, "be")) {
    uint32_t w[19];
    memset(w, 0, sizeof w);
    setbits(w, 573, 6, num(tok[1]));
    setbits(w, 561, 12, num(tok[2]));
    setbits(w, 545, 16, num(tok[3]));
    setbits(w, 537, 8, num(tok[4]));
    setbits(w, 513, 24, num(tok[5]));
    setbits(w, 512, 1, num(tok[6]));
    set_sqe(w, num(tok[7]));
    ocn_model_be_cmd(cycle, w);
  } else if (!strcmp(op, "flush")) {
    uint32_t w[19];
    memset(w, 0, sizeof w);
    if (!strcmp(tok[1], "be")) {
      setbits(w, 579, 1, 1);
      setbits(w, 573, 6, num(tok[2]));
      ocn_model_be_cmd(cycle, w);
    } else {
      setbits(w, 530, 1, 1);
      setbits(w, 524, 6, num(tok[2]));
      ocn_model_adm_cmd(cycle, w);
    }
  } else if (!strcmp(op, "xfer")) {
    uint32_t w[7] = {0, 0, 0, 0, 0, 0, 0};
    setbits(w, 184, 12, num(tok[2]));
    setbits(w, 183, 1, num(tok[3]));
    setbits(w, 159, 24, num(tok[4]));
    setbits(w, 135, 24, num(tok[5]));
    setbits(w, 111, 24, num(tok[6]));
    setbits(w, 79, 32, num(tok[7]));
    ocn_model_xfer_msg(cycle, (int)num(tok[1]), w);
  } else if (!strcmp(op, "cpl")) {
    uint32_t w[7] = {0, 0, 0, 0, 0, 0, 0};
    setbits(w, 196, 1, 1);
    setbits(w, 184, 12, num(tok[2]));
    setbits(w, 47, 32, num(tok[3]));
    setbits(w, 15, 32, num(tok[4]));
    setbits(w, 0, 15, num(tok[5]));
    ocn_model_xfer_msg(cycle, (int)num(tok[1]), w);
  } else if (!strcmp(op, "done")) {
    uint32_t w[1] = {0};
    setbits(w, 17, 12, num(tok[2]));
    setbits(w, 15, 2, num(tok[3]));
    setbits(w, 0, 15, num(tok[4]));
    ocn_model_xfer_done(cycle, (int)num(tok[1]), w);
  } else if (!strcmp(op, "evt")) {
    uint32_t w[2] = {0, 0};
    setbits(w, 38, 3, num(tok[1]));
    setbits(w, 32, 6, num(tok[2]));
    setbits(w, 0, 32, num(tok[3]));
    ocn_model_evt(cycle, w);
  } else if (!strcmp(op, "hwr") || !strcmp(op, "bwr")) {
    /* hwr SEQ HOST_ADDR LEN BUF_ADDR [FUNC]: the block copies buffer bytes to the host, bwr the reverse */
    int seq = (int)num(tok[1]);
    uint64_t a = num(tok[2]), src = num(tok[4]);
    uint32_t n = (uint32_t)num(tok[3]), i;
    uint8_t *bytes = (uint8_t *)malloc(n);
    for (i = 0; i < n; i++) bytes[i] = op[0] == 'h' ? mem_get(buf_mem, src + i) : mem_get(host_mem, src + i);
    if (ntok > 5 && !strcmp(tok[5], "corrupt")) bytes[n / 2] ^= 0x5A;
    block_write(op[0] == 'h', seq, a, n, bytes, 0);
    free(bytes);
  } else if (!strcmp(op, "ar")) {
    /* ar ADDR BEATS FUNC: one host read burst at its AR handshake */
    ocn_model_host_ar(cycle, (long long)num(tok[1]), (int)num(tok[2]), (int)num(tok[3]));
  } else if (!strcmp(op, "hb")) {
    ocn_model_host_b(cycle, (int)num(tok[1]), (int)num(tok[2]));
  } else if (!strcmp(op, "bb")) {
    ocn_model_buf_b(cycle, (int)num(tok[1]), (int)num(tok[2]));
  } else if (!strcmp(op, "cqe")) {
    uint8_t e[16];
    uint32_t dw3 = (uint32_t)(keyval(tok, ntok, "cid", 0) | (keyval(tok, ntok, "phase", 0) << 16) |
                              (keyval(tok, ntok, "status", 0) << 17));
    uint32_t dw2 = (uint32_t)(keyval(tok, ntok, "sqhd", 0) | (keyval(tok, ntok, "sqid", 0) << 16));
    uint32_t dws[4];
    int i;
    dws[0] = (uint32_t)keyval(tok, ntok, "dw0", 0);
    dws[1] = (uint32_t)keyval(tok, ntok, "dw1", 0);
    dws[2] = dw2;
    dws[3] = dw3;
    for (i = 0; i < 16; i++) e[i] = (uint8_t)(dws[i / 4] >> (8 * (i % 4)));
    block_write(1, (int)num(tok[1]), num(tok[2]), 16, e, 0);
  } else if (!strcmp(op, "msix")) {
    uint8_t e[4];
    uint32_t v = (uint32_t)num(tok[4]);
    int i;
    for (i = 0; i < 4; i++) e[i] = (uint8_t)(v >> (8 * i));
    block_write(1, (int)num(tok[1]), num(tok[3]), 4, e, (int)num(tok[2]));
  } else if (!strcmp(op, "expect_pending")) {
    int n = ocn_model_pending();
    if (n != (int)num(tok[1])) {
      char text[700];
      snprintf(text, sizeof text, "%d, expected %d: %s", n, (int)num(tok[1]), ocn_model_pending_text());
      case_fail("pending %s", text);
    }
  } else if (!strcmp(op, "expect_csts")) {
    if (ocn_model_csts((int)num(tok[1])) != (int)num(tok[2])) case_fail("csts differs from %s", tok[2]);
  } else if (!strcmp(op, "expect_msix")) {
    int f = (int)num(tok[1]), v = (int)num(tok[2]);
    if (ocn_model_msix_sent(f, v) != (int)num(tok[3]) || ocn_model_msix_expected(f, v) != (int)num(tok[4]))
      case_fail("MSI-X counts differ for vector %s", tok[2]);
  } else if (!strcmp(op, "expect_pba")) {
    if (ocn_model_pba((int)num(tok[1]), (int)num(tok[2])) != (int)num(tok[3])) case_fail("PBA bit differs for vector %s", tok[2]);
  } else if (!strcmp(op, "expect_error")) {
    int n = ocn_model_error_count(), i, hit = 0;
    for (i = 0; i < n && i < 32; i++)
      if (strstr(ocn_model_error(i), tok[1])) hit = 1;
    if (!hit) case_fail("no model error containing \"%s\"", tok[1]);
    ocn_model_clear_errors();
  } else if (!strcmp(op, "expect_clean")) {
    if (check_errors()) case_fail("%s", "unexpected model errors");
    ocn_model_clear_errors();
  } else if (!strcmp(op, "final")) {
    uint32_t h;
    for (h = 0; h < MEM_SLOTS; h++) {
      if (host_mem[h].used) ocn_model_host_final_byte((long long)host_mem[h].addr, host_mem[h].value);
      if (buf_mem[h].used) ocn_model_buf_final_byte((long long)buf_mem[h].addr, buf_mem[h].value);
    }
    ocn_model_final();
    if (ntok > 1) {
      int n = ocn_model_error_count(), i, hit = 0;
      for (i = 0; i < n && i < 32; i++)
        if (strstr(ocn_model_error(i), tok[1])) hit = 1;
      if (!hit) case_fail("final check reported no error containing \"%s\"", tok[1]);
      ocn_model_clear_errors();
    } else if (check_errors()) {
      case_fail("%s", "final check failed");
      ocn_model_clear_errors();
    }
  } else {
    case_fail("unknown step %s", op);
    return -1;
  }
  return 0;
}

static void run_file(const char *path, int depth) {
  FILE *fp = fopen(path, "r");
  char line[1024];
  int saved_line = line_no;
  line_no = 0;
  if (!fp) {
    case_fail("cannot open %s", path);
    line_no = saved_line;
    return;
  }
  while (fgets(line, sizeof line, fp)) {
    char *tok[64], *hash = strchr(line, '#'), *p;
    int ntok = 0;
    line_no++;
    if (hash) *hash = 0;
    for (p = strtok(line, " \t\r\n"); p && ntok < 64; p = strtok(NULL, " \t\r\n")) tok[ntok++] = p;
    if (!ntok) continue;
    if (!strcmp(tok[0], "include")) {
      char inc[600];
      const char *slash = strrchr(path, '/');
      if (depth > 4) {
        case_fail("%s", "includes nested too deeply");
        break;
      }
      snprintf(inc, sizeof inc, "%.*s%s", slash ? (int)(slash - path + 1) : 0, path, tok[1]);
      run_file(inc, depth + 1);
      continue;
    }
    if (run_line(tok, ntok) < 0) break;
    if (ocn_model_error_count() && strcmp(tok[0], "expect_error") != 0) {
      /* an error is only allowed right before the step that expects it */
      char next[1024];
      long here = ftell(fp);
      int expected = 0;
      while (fgets(next, sizeof next, fp)) {
        char *q = next;
        while (*q == ' ' || *q == '\t') q++;
        if (*q == '#' || *q == '\n' || *q == 0) continue;
        expected = strncmp(q, "expect_error", 12) == 0 || strncmp(q, "final ", 6) == 0;
        break;
      }
      fseek(fp, here, SEEK_SET);
      if (!expected) {
        check_errors();
        case_fail("%s", "unexpected model error");
        ocn_model_clear_errors();
      }
    }
  }
  fclose(fp);
  line_no = saved_line;
}

static void run_case(const char *path) {
  int before = failures;
  case_name = path;
  ocn_model_init(1, 1, 1);
  ocn_model_clear_errors();
  memset(host_mem, 0, MEM_SLOTS * sizeof(cell_t));
  memset(buf_mem, 0, MEM_SLOTS * sizeof(cell_t));
  cycle = 0;
  run_file(path, 0);
  printf("%s %s\n", failures == before ? "PASS" : "FAIL", path);
}

int main(int argc, char **argv) {
  int i;
  host_mem = (cell_t *)calloc(MEM_SLOTS, sizeof(cell_t));
  buf_mem = (cell_t *)calloc(MEM_SLOTS, sizeof(cell_t));
  if (!host_mem || !buf_mem) return 2;
  for (i = 1; i < argc; i++) run_case(argv[i]);
  if (failures)
    printf("TEST FAILED: %d case checks failed\n", failures);
  else
    printf("TEST PASSED\n");
  return failures ? 1 : 0;
}
