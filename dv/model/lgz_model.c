/* Legazpi-FEC reference model */
#include "lgz_model.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lgz_model_int.h"
#include "lgz_model_util.h"

#define PAGE_BITS 12
#define PAGE_SIZE (1 << PAGE_BITS)
#define HASH_SIZE 65536
#define TB_CONTEXTS 16

#define STATUS_OK 0
#define STATUS_DESC_ERROR 1
#define STATUS_FAULT 2
#define STATUS_BUS_ERROR 3
#define STATUS_ABORTED 4

#define STREAM_INPUT 1
#define STREAM_HARQ_RD 2
#define STREAM_HARQ_WR 3
#define STREAM_OUTPUT 4

#define WQ_NUM 8

/* Access bits of a page */
#define ACCESS_READ 1
#define ACCESS_WRITE 2
#define ACCESS_ALL 3

/* Page response codes and what a SUCCESS grants */
#define PR_SUCCESS 0
#define PR_INVALID 1
#define PR_FAILURE 2
#define GRANT_ASKED 0
#define GRANT_ALL 1
#define GRANT_READ 2
#define GRANT_NONE 3

/* Record pr field */
#define PR_NONE 0
#define PR_ENDED_INVALID 1
#define PR_ENDED_FAILURE 2
#define PR_STILL_DENIED 3

struct page {
  struct page *next;
  int pasid;
  uint64_t vpn;
  int access;
  int response;
  int grant;
  uint8_t *data;
};

struct tb_context {
  int open;
  int owner;
  uint32_t crc;
};

static struct page *pages[HASH_SIZE];
static struct tb_context contexts[TB_CONTEXTS];

/* PASID whose row abort is in force, from the abort to the next command */
static int blocked_pasid;
static int row_blocked;

static uint32_t desc[16];
static uint32_t record[8];
static int out_bytes;
static int last_pasid;
static int end_status;
static int end_stream;
static int pr_enable[WQ_NUM];
/* Engine that dispatched the next job: 0 decoder, 1 encoder, -1 not known */
static int dispatch_engine = -1;
static int run_wq;
static int run_requests;
static int run_failed;
static uint16_t cb_map[3 * (LGZ_POS_MAX + 31)];

/* Sparse memory */
static unsigned page_hash(int pasid, uint64_t vpn) {
  uint64_t mix = vpn * 0x9E3779B97F4A7C15ull ^ (uint64_t)pasid * 0xC2B2AE35u;
  return (unsigned)(mix >> 48) & (HASH_SIZE - 1);
}

static struct page *page_find(int pasid, uint64_t vpn, int create) {
  unsigned slot = page_hash(pasid, vpn);
  for (struct page *p = pages[slot]; p; p = p->next)
    if (p->pasid == pasid && p->vpn == vpn) return p;
  if (!create) return NULL;
  struct page *p = (struct page *)calloc(1, sizeof *p);
  p->pasid = pasid;
  p->vpn = vpn;
  p->access = ACCESS_ALL;
  p->response = PR_SUCCESS;
  p->grant = GRANT_ALL;
  p->next = pages[slot];
  pages[slot] = p;
  return p;
}

static void mem_write(int pasid, uint64_t addr, uint8_t value) {
  struct page *p = page_find(pasid, addr >> PAGE_BITS, 1);
  if (!p->data) p->data = (uint8_t *)calloc(PAGE_SIZE, 1);
  p->data[addr & (PAGE_SIZE - 1)] = value;
}

static uint8_t mem_read(int pasid, uint64_t addr) {
  struct page *p = page_find(pasid, addr >> PAGE_BITS, 0);
  if (!p || !p->data) return 0;
  return p->data[addr & (PAGE_SIZE - 1)];
}

static int page_access(int pasid, uint64_t vpn) {
  struct page *p = page_find(pasid, vpn, 0);
  return p ? p->access : ACCESS_ALL;
}

/* Answer a page request as the host does: SUCCESS adds what the page's
   grant gives, the other codes change nothing. Return the record's pr
   value, or -1 when the page now has the access */
static int page_request(int pasid, uint64_t vpn, int need) {
  struct page *p = page_find(pasid, vpn, 1);
  run_requests++;
  if (p->response != PR_SUCCESS) {
    run_failed++;
    return p->response == PR_INVALID ? PR_ENDED_INVALID : PR_ENDED_FAILURE;
  }
  switch (p->grant) {
    case GRANT_ASKED:
      p->access |= need == ACCESS_WRITE ? ACCESS_ALL : ACCESS_READ;
      break;
    case GRANT_ALL:
      p->access = ACCESS_ALL;
      break;
    case GRANT_READ:
      p->access |= ACCESS_READ;
      break;
    default:
      break;
  }
  return (p->access & need) == need ? -1 : PR_STILL_DENIED;
}

/* Find the first page of a stream without the access. A stream that may
   send page requests asks for each such page once and goes on when the
   answer gives the access. */
static int stream_fault(int pasid, uint64_t addr, uint64_t length, int need, int may_request,
                        uint64_t *fault_addr, int *pr) {
  *pr = PR_NONE;
  if (length == 0) return 0;
  uint64_t first = addr >> PAGE_BITS;
  uint64_t last = (addr + length - 1) >> PAGE_BITS;
  for (uint64_t vpn = first; vpn <= last; vpn++) {
    if ((page_access(pasid, vpn) & need) == need) continue;
    if (may_request) {
      int outcome = page_request(pasid, vpn, need);
      if (outcome < 0) continue;
      *pr = outcome;
    }
    *fault_addr = vpn == first ? addr : vpn << PAGE_BITS;
    return 1;
  }
  return 0;
}

void lgz_model_reset(void) {
  dispatch_engine = -1;
  for (int slot = 0; slot < HASH_SIZE; slot++) {
    struct page *p = pages[slot];
    while (p) {
      struct page *next = p->next;
      free(p->data);
      free(p);
      p = next;
    }
    pages[slot] = NULL;
  }
  memset(contexts, 0, sizeof contexts);
  memset(pr_enable, 0, sizeof pr_enable);
  row_blocked = 0;
  run_requests = 0;
  run_failed = 0;
  memset(desc, 0, sizeof desc);
  memset(record, 0, sizeof record);
  out_bytes = 0;
  last_pasid = 0;
  end_status = STATUS_OK;
  end_stream = 0;
}

void lgz_model_mem_write8(int pasid, long long addr, int value) {
  mem_write(pasid, (uint64_t)addr, (uint8_t)value);
}

int lgz_model_mem_read8(int pasid, long long addr) {
  return mem_read(pasid, (uint64_t)addr);
}

void lgz_model_mem_write_block(int pasid, long long addr,
                               const unsigned char *data, int count) {
  for (int i = 0; i < count; i++) mem_write(pasid, (uint64_t)addr + i, data[i]);
}

void lgz_model_mem_read_block(int pasid, long long addr, unsigned char *data,
                              int count) {
  for (int i = 0; i < count; i++) data[i] = mem_read(pasid, (uint64_t)addr + i);
}

void lgz_model_deny_page(int pasid, long long vpn) {
  page_find(pasid, (uint64_t)vpn, 1)->access = 0;
}

void lgz_model_page_access(int pasid, long long vpn, int read, int write) {
  page_find(pasid, (uint64_t)vpn, 1)->access = (read ? ACCESS_READ : 0) | (write ? ACCESS_WRITE : 0);
}

void lgz_model_page_response(int pasid, long long vpn, int code, int grant) {
  struct page *p = page_find(pasid, (uint64_t)vpn, 1);
  p->response = code == PR_SUCCESS ? PR_SUCCESS : code == PR_INVALID ? PR_INVALID : PR_FAILURE;
  p->grant = grant & 3;
}

int lgz_model_page_state(int pasid, long long vpn) { return page_access(pasid, (uint64_t)vpn); }

void lgz_model_set_engine(int engine) { dispatch_engine = engine; }

void lgz_model_set_pr_enable(int wq, int enable) {
  if (wq >= 0 && wq < WQ_NUM) pr_enable[wq] = enable != 0;
}

int lgz_model_pr_requests(void) { return run_requests; }
int lgz_model_pr_failed(void) { return run_failed; }

/* Descriptor fields */
static uint32_t field(int word, int lsb, int width) {
  return (desc[word] >> lsb) & ((width == 32) ? 0xFFFFFFFFu : ((1u << width) - 1));
}

static uint64_t desc_addr(int word) {
  return (uint64_t)desc[word] | ((uint64_t)desc[word + 1] << 32);
}

#define D_OPCODE field(0, 0, 8)
#define D_OVERLAP field(0, 8, 1)
#define D_OUT_LLR field(0, 9, 1)
#define D_HARQ_IN field(0, 10, 1)
#define D_HARQ_OUT field(0, 11, 1)
#define D_BLOCK_ON_FAULT field(0, 13, 1)
#define D_STOP field(0, 16, 2)
#define D_TB_FIRST field(0, 18, 1)
#define D_TB_LAST field(0, 19, 1)
#define D_CB_CRC24B field(0, 20, 1)
#define D_CRC_ATTACH field(0, 21, 1)
#define D_TB field(0, 22, 1)
#define D_TB_CTX field(0, 24, 4)
#define D_K field(1, 0, 13)
#define D_F field(1, 16, 6)
#define D_HI field(1, 24, 5)
#define D_F1 field(2, 0, 13)
#define D_F2 field(2, 16, 13)
#define D_E field(3, 0, 17)
#define D_W field(3, 24, 7)
#define D_K0 field(4, 0, 15)
#define D_NCB field(4, 16, 15)
#define D_TAG field(6, 0, 32)

static const uint32_t reserved_mask[8] = {0xF080C000u, 0xE0C0E000u,
                                          0xE000E000u, 0x80FE0000u,
                                          0x80008000u, 0xFFFFF800u,
                                          0x00000000u, 0xFFFFFFFFu};

/* Decode-only bits of word 0: overlap, out_llr, harq_in, harq_out, stop,
   tb_first, tb_last, tb and tb_ctx */
#define ENCODE_REFUSED_MASK 0x0F4F0F00u

void lgz_model_set_desc_word(int index, int value) {
  if (index >= 0 && index < 16) desc[index] = (uint32_t)value;
}

static int kpi_of(int k) { return 32 * ((k + 4 + 31) / 32); }

/* Return the first failing check code, 0 when valid */
static int check_desc(int pasid, int wq) {
  int opcode = (int)D_OPCODE;
  int k = (int)D_K;
  int f = (int)D_F;
  int ncb = (int)D_NCB;
  int hi = (int)D_HI;
  int w = (int)D_W;
  int stop = (int)D_STOP;

  int encode = opcode == 2;

  if (opcode != 1 && opcode != 2) return 1;
  if (dispatch_engine >= 0 && encode != dispatch_engine) return 1;
  if (lgz_k_index(k) < 0) return 2;
  if (f > 63 || f >= k) return 3;
  if (encode && D_CRC_ATTACH && f + 24 >= k) return 3;
  if (D_E == 0) return 4;
  if (ncb == 0 || ncb > 3 * kpi_of(k)) return 5;

  /* Count non-NULL positions below Ncb */
  lgz_cb_build(k, f, cb_map);
  int usable = 0;
  for (int i = 0; i < ncb && !usable; i++) usable = cb_map[i] != LGZ_CB_NULL;
  if (!usable) return 6;

  if ((int)D_K0 >= ncb) return 7;
  if (!encode && (hi < 2 || hi > 16)) return 8;
  if (!encode && ((w & 1) || w < 16 || w > 64)) return 9;
  for (int word = 0; word < 8; word++)
    if (desc[word] & reserved_mask[word]) return 10;
  if (encode && (desc[0] & ENCODE_REFUSED_MASK)) return 10;
  if (stop == 3 || (stop == 2 && !(D_TB && D_TB_LAST))) return 11;

  /* Check the TB context rules */
  struct tb_context *ctx = &contexts[D_TB_CTX];
  if (!D_TB) {
    if (D_TB_FIRST || D_TB_LAST) return 12;
  } else if (D_TB_FIRST) {
    if (ctx->open) return 12;
  } else {
    if (!ctx->open || ctx->owner != pasid) return 12;
  }

  if ((int)D_F1 >= k || (int)D_F2 >= k) return 13;
  if (D_BLOCK_ON_FAULT && !pr_enable[wq & (WQ_NUM - 1)]) return 14;
  return 0;
}

int lgz_model_validate_on(int pasid, int wq) {
  int code = check_desc(pasid, wq);
  return code ? (STATUS_DESC_ERROR << 8) | code : 0;
}

int lgz_model_validate_for(int pasid) { return lgz_model_validate_on(pasid, run_wq); }

/* Check TB context ownership against the PASID of the last run, because
   this call has no PASID; lgz_model_validate_for takes one */
int lgz_model_validate(void) { return lgz_model_validate_for(last_pasid); }

/* Encoder cycle function from the raw fields K, F, E and Ncb: the RSC pass,
   one cycle per output word, and for a matrix of fewer than 64 rows the
   slower walk of the rate matcher, with a linear copy when E exceeds n */
int lgz_model_enc_cycles(int k, int f, int e, int ncb) {
  int rows = k / 32 + 1;
  int dummies = ((28 - k % 32) % 32 + 32) % 32;
  int kpi = 32 * rows;
  int nulls = dummies + f;
  int bound = ncb <= kpi ? nulls : 2 * nulls + dummies;
  int n = ncb > bound ? ncb - bound : 1;
  int small = rows < 64;
  int copy = small && e > n;
  int shift = n >= 64 ? 0 : n >= 16 ? 1 : n >= 8 ? 2 : n >= 4 ? 3 : n >= 2 ? 4 : 5;
  int words = (e + 63) / 64;
  int rsc = (k + 4 + 7) / 8;

  if (copy) return rsc + (words << shift) + ncb / 64 + 64;
  if (small) return rsc + words + 64;
  return rsc + words;
}

int lgz_model_cost(void) {
  int k = (int)D_K;
  int lanes = lgz_lanes_for(k);
  int sub_len = k / lanes;
  int length = (int)D_W / 2 + LGZ_ACQ_LEN + LGZ_PIPE;
  int border = (int)D_W / 4 < sub_len / 2 ? (int)D_W / 4 : sub_len / 2;
  int hi = (int)D_HI;

  /* The scheduler's cost is 16 bits wide */
  if (D_OPCODE == 2) {
    int cost = lgz_model_enc_cycles(k, (int)D_F, (int)D_E, (int)D_NCB) + LGZ_JOB_GAP;
    return cost < 65535 ? cost : 65535;
  }
  if (D_OVERLAP) return hi * (sub_len / 2 + border) + length + LGZ_JOB_GAP;
  return border + hi * (sub_len / 2 + length) + LGZ_JOB_GAP;
}

/* Record assembly */
static void record_clear(int pasid, int wq) {
  memset(record, 0, sizeof record);
  record[0] = 1u << 31;
  record[5] = D_TAG;
  record[6] = ((uint32_t)pasid & 0xFFFFFu) | (((uint32_t)wq & 7u) << 24);
  out_bytes = 0;
}

static void record_fault(int stream, uint64_t start, uint64_t fault_addr, int pr) {
  record[0] = (1u << 31) | ((uint32_t)pr << 20) | ((uint32_t)stream << 8) | STATUS_FAULT;
  record[1] = (uint32_t)(fault_addr - start);
  record[2] = (uint32_t)fault_addr;
  record[3] = (uint32_t)(fault_addr >> 32);
}

static void record_end(int status, int stream) {
  memset(record, 0, 5 * sizeof record[0]);
  record[0] = (1u << 31) | ((uint32_t)stream << 8) | (uint32_t)status;
}

/* Test whether the testbench ends this run with an error on a stream */
static int ends_at(int stream) { return end_status == STATUS_BUS_ERROR && end_stream == stream; }

static void record_store(int pasid) {
  uint64_t addr = desc_addr(14);
  uint64_t fault_addr;
  int pr;
  if (stream_fault(pasid, addr, 32, ACCESS_WRITE, 0, &fault_addr, &pr)) return;
  for (int i = 0; i < 32; i++)
    mem_write(pasid, addr + i, (uint8_t)(record[i / 4] >> (8 * (i % 4))));
}

/* Write stream bytes */
static void stream_write(int pasid, uint64_t addr, const uint8_t *data,
                         uint64_t length) {
  for (uint64_t i = 0; i < length; i++) mem_write(pasid, addr + i, data[i]);
}

static int8_t clamp8(int value) { return (int8_t)lgz_sat((int8_t)value, 127); }

static int run_decode(int pasid) {
  static uint8_t buffer[3 * LGZ_POS_MAX + 16];
  static int16_t accumulated[3][LGZ_POS_MAX];
  static uint8_t received[3][LGZ_POS_MAX];
  int k = (int)D_K;
  int f = (int)D_F;
  int e = (int)D_E;
  int ncb = (int)D_NCB;
  int lanes = lgz_lanes_for(k);
  int sub_len = k / lanes;
  int harq_len = 3 * k + 12;
  uint64_t in_addr = desc_addr(8);
  uint64_t harq_addr = desc_addr(10);
  uint64_t out_addr = desc_addr(12);
  uint64_t fault_addr;
  int pr;
  int requests = (int)D_BLOCK_ON_FAULT;
  int out_len = D_OUT_LLR ? k - f : (k - f + 7) / 8;

  /* Check the streams in their order */
  if (stream_fault(pasid, in_addr, (uint64_t)e, ACCESS_READ, requests, &fault_addr, &pr)) {
    record_fault(STREAM_INPUT, in_addr, fault_addr, pr);
    return STATUS_FAULT;
  }
  if (D_HARQ_IN &&
      stream_fault(pasid, harq_addr, harq_len, ACCESS_READ, requests, &fault_addr, &pr)) {
    record_fault(STREAM_HARQ_RD, harq_addr, fault_addr, pr);
    return STATUS_FAULT;
  }
  if (ends_at(STREAM_INPUT) || (D_HARQ_IN && ends_at(STREAM_HARQ_RD))) {
    record_end(STATUS_BUS_ERROR, end_stream);
    return STATUS_BUS_ERROR;
  }

  /* Place the input on the circular buffer */
  lgz_cb_build(k, f, cb_map);
  memset(accumulated, 0, sizeof accumulated);
  memset(received, 0, sizeof received);
  for (int j = 0, i = (int)D_K0; j < e; i = (i + 1 == ncb) ? 0 : i + 1) {
    uint16_t entry = cb_map[i];
    if (entry == LGZ_CB_NULL) continue;
    int stream = entry >> 13;
    int pos = entry & 0x1FFF;
    int value = clamp8(mem_read(pasid, in_addr + (uint64_t)j));
    accumulated[stream][pos] = (int16_t)(received[stream][pos]
                                             ? lgz_sat(accumulated[stream][pos] + value, 127)
                                             : value);
    received[stream][pos] = 1;
    j++;
  }

  /* Combine with the HARQ image and force the filler */
  for (int s = 0; s < 3; s++) {
    for (int pos = 0; pos < k + 4; pos++) {
      int stored = 0;
      if (D_HARQ_IN) {
        uint64_t offset = pos < k ? (uint64_t)s * k + (uint64_t)(pos % sub_len) * lanes +
                                        (uint64_t)(pos / sub_len)
                                  : (uint64_t)3 * k + 4 * s + (pos - k);
        stored = (int8_t)mem_read(pasid, harq_addr + offset);
      }
      int value = lgz_sat(stored + accumulated[s][pos], 127);
      if (pos < f && s == 0) value = 127;
      if (pos < f && s == 1) value = 0;
      lgz_dec_llr[s][pos] = (int8_t)value;
    }
  }

  /* Write the HARQ image back */
  if (D_HARQ_OUT) {
    for (int s = 0; s < 3; s++)
      for (int pos = 0; pos < k; pos++)
        buffer[s * k + (pos % sub_len) * lanes + pos / sub_len] =
            (uint8_t)lgz_dec_llr[s][pos];
    for (int s = 0; s < 3; s++)
      for (int t = 0; t < 4; t++) buffer[3 * k + 4 * s + t] = (uint8_t)lgz_dec_llr[s][k + t];
    if (stream_fault(pasid, harq_addr, harq_len, ACCESS_WRITE, requests, &fault_addr, &pr)) {
      stream_write(pasid, harq_addr, buffer, fault_addr - harq_addr);
      record_fault(STREAM_HARQ_WR, harq_addr, fault_addr, pr);
      return STATUS_FAULT;
    }
    if (ends_at(STREAM_HARQ_WR)) {
      record_end(STATUS_BUS_ERROR, STREAM_HARQ_WR);
      return STATUS_BUS_ERROR;
    }
    stream_write(pasid, harq_addr, buffer, harq_len);
  }

  /* Decode from the context value after every earlier CB of the context,
     and fold only when the whole job ends well */
  struct tb_context *ctx = &contexts[D_TB_CTX];
  struct lgz_dec_cfg setup;
  setup.k = k;
  setup.f = f;
  setup.f1 = (int)D_F1;
  setup.f2 = (int)D_F2;
  setup.half_iters = (int)D_HI;
  setup.window = (int)D_W;
  setup.overlap = (int)D_OVERLAP;
  setup.stop = (int)D_STOP;
  setup.cb_crc24b = (int)D_CB_CRC24B;
  setup.tb_ctx = D_TB && !D_TB_FIRST ? ctx->crc : 0;
  int done = lgz_dec_run(&setup);
  int last = done - 1;

  /* Flags and counts of the record */
  uint32_t flags = 0;
  int pass = (int)D_STOP == 2 ? lgz_dec_tb_pass(last) : lgz_dec_cb_pass(last);
  if (lgz_dec_cb_pass(last)) flags |= 1u;
  if (D_TB && D_TB_LAST && lgz_dec_tb_pass(last)) flags |= 2u;
  if (D_STOP != 0 && !pass) flags |= 4u;
  if (lgz_dec_conflict()) flags |= 8u;

  /* Pack the output */
  memset(buffer, 0, (size_t)out_len);
  for (int j = 0; j < k - f; j++) {
    if (D_OUT_LLR)
      buffer[j] = (uint8_t)lgz_dec_app(last, f + j);
    else if (lgz_dec_hard(last, f + j))
      buffer[j / 8] |= (uint8_t)(1u << (j % 8));
  }
  if (stream_fault(pasid, out_addr, (uint64_t)out_len, ACCESS_WRITE, requests, &fault_addr,
                   &pr)) {
    stream_write(pasid, out_addr, buffer, fault_addr - out_addr);
    record_fault(STREAM_OUTPUT, out_addr, fault_addr, pr);
    return STATUS_FAULT;
  }
  if (ends_at(STREAM_OUTPUT)) {
    record_end(STATUS_BUS_ERROR, STREAM_OUTPUT);
    return STATUS_BUS_ERROR;
  }
  stream_write(pasid, out_addr, buffer, (uint64_t)out_len);
  if (D_TB) ctx->crc = lgz_dec_tb_crc(last);

  record[0] |= (flags << 16) | ((uint32_t)done << 24);
  record[1] = (uint32_t)out_len;
  record[4] = (uint32_t)lgz_dec_cycles();
  out_bytes = out_len;
  return STATUS_OK;
}

static int run_encode(int pasid) {
  static uint8_t bits[LGZ_K_MAX];
  static uint8_t streams[3][LGZ_POS_MAX];
  static uint8_t buffer[(1 << 17) / 8 + 8];
  int k = (int)D_K;
  int f = (int)D_F;
  int e = (int)D_E;
  int ncb = (int)D_NCB;
  int payload = k - f - (D_CRC_ATTACH ? 24 : 0);
  int in_len = (payload + 7) / 8;
  int out_len = (e + 7) / 8;
  uint64_t in_addr = desc_addr(8);
  uint64_t out_addr = desc_addr(12);
  uint64_t fault_addr;
  int pr;
  int requests = (int)D_BLOCK_ON_FAULT;

  if (stream_fault(pasid, in_addr, (uint64_t)in_len, ACCESS_READ, requests, &fault_addr, &pr)) {
    record_fault(STREAM_INPUT, in_addr, fault_addr, pr);
    return STATUS_FAULT;
  }
  if (ends_at(STREAM_INPUT)) {
    record_end(STATUS_BUS_ERROR, STREAM_INPUT);
    return STATUS_BUS_ERROR;
  }

  /* Build the code block: filler, payload, optional CRC */
  memset(bits, 0, sizeof bits);
  for (int j = 0; j < payload; j++)
    bits[f + j] = (mem_read(pasid, in_addr + (uint64_t)(j / 8)) >> (j % 8)) & 1;
  if (D_CRC_ATTACH) {
    uint32_t crc = lgz_crc_bits(D_CB_CRC24B ? LGZ_CRC24B : LGZ_CRC24A, bits + f, payload);
    for (int t = 0; t < 24; t++) bits[k - 24 + t] = (crc >> (23 - t)) & 1;
  }
  lgz_enc_turbo(k, (int)D_F1, (int)D_F2, bits, streams[0], streams[1], streams[2]);

  /* Select E bits from the circular buffer */
  lgz_cb_build(k, f, cb_map);
  memset(buffer, 0, (size_t)out_len);
  for (int j = 0, i = (int)D_K0; j < e; i = (i + 1 == ncb) ? 0 : i + 1) {
    uint16_t entry = cb_map[i];
    if (entry == LGZ_CB_NULL) continue;
    if (streams[entry >> 13][entry & 0x1FFF]) buffer[j / 8] |= (uint8_t)(1u << (j % 8));
    j++;
  }

  if (stream_fault(pasid, out_addr, (uint64_t)out_len, ACCESS_WRITE, requests, &fault_addr,
                   &pr)) {
    stream_write(pasid, out_addr, buffer, fault_addr - out_addr);
    record_fault(STREAM_OUTPUT, out_addr, fault_addr, pr);
    return STATUS_FAULT;
  }
  if (ends_at(STREAM_OUTPUT)) {
    record_end(STATUS_BUS_ERROR, STREAM_OUTPUT);
    return STATUS_BUS_ERROR;
  }
  stream_write(pasid, out_addr, buffer, (uint64_t)out_len);
  record[1] = (uint32_t)out_len;
  record[4] = (uint32_t)lgz_model_enc_cycles(k, f, e, ncb);
  out_bytes = out_len;
  return STATUS_OK;
}

int lgz_model_run_end(int pasid, int wq, int status_end, int stream_end) {
  int status;
  last_pasid = pasid;
  run_wq = wq;
  run_requests = 0;
  run_failed = 0;
  record_clear(pasid, wq);
  end_status = status_end;
  end_stream = stream_end;

  /* Validate and update the TB context, which an encode job never uses */
  int code = check_desc(pasid, wq);
  if (code && end_status != STATUS_ABORTED) {
    record[0] |= ((uint32_t)code << 8) | STATUS_DESC_ERROR;
    record_store(pasid);
    return STATUS_DESC_ERROR;
  }
  /* A CB that a row abort ends opens or closes nothing, since the abort
     leaves every context of its PASID closed */
  struct tb_context *ctx = &contexts[D_TB_CTX];
  int applies = !code && D_TB &&
                !(end_status == STATUS_ABORTED && row_blocked && blocked_pasid == pasid);
  if (applies && D_TB_FIRST && !D_TB_LAST) {
    ctx->open = 1;
    ctx->owner = pasid;
  } else if (applies && D_TB_LAST) {
    ctx->open = 0;
  }

  /* Settle an aborted job without a fold and without touching memory,
     whose partial writes are undefined */
  if (end_status == STATUS_ABORTED) {
    record_end(STATUS_ABORTED, 0);
    record_store(pasid);
    return STATUS_ABORTED;
  }

  status = D_OPCODE == 2 ? run_encode(pasid) : run_decode(pasid);
  record_store(pasid);
  return status;
}

int lgz_model_run(int pasid, int wq) { return lgz_model_run_end(pasid, wq, STATUS_OK, 0); }

void lgz_model_close_contexts(int pasid) {
  for (int i = 0; i < TB_CONTEXTS; i++)
    if (contexts[i].open && contexts[i].owner == pasid) contexts[i].open = 0;
  blocked_pasid = pasid;
  row_blocked = 1;
}

void lgz_model_release_rows(void) { row_blocked = 0; }

int lgz_model_rec_word(int index) {
  return (index >= 0 && index < 8) ? (int)record[index] : 0;
}

int lgz_model_out_bytes(void) { return out_bytes; }

/* Decoder alone */
static struct lgz_dec_cfg direct;

void lgz_model_decode_setup(int k, int f, int f1, int f2, int half_iters,
                            int window, int overlap, int stop, int cb_crc24b) {
  direct.k = k;
  direct.f = f;
  direct.f1 = f1;
  direct.f2 = f2;
  direct.half_iters = half_iters;
  direct.window = window;
  direct.overlap = overlap;
  direct.stop = stop;
  direct.cb_crc24b = cb_crc24b;
  direct.tb_ctx = 0;
  memset(lgz_dec_llr, 0, sizeof lgz_dec_llr);
}

void lgz_model_set_llr(int stream, int pos, int value) {
  if (stream >= 0 && stream < 3 && pos >= 0 && pos < LGZ_POS_MAX)
    lgz_dec_llr[stream][pos] = (int8_t)lgz_sat(value, 127);
}

void lgz_model_set_llr_block(int stream, const signed char *values, int count) {
  for (int pos = 0; pos < count; pos++) lgz_model_set_llr(stream, pos, values[pos]);
}

int lgz_model_decode_run(void) {
  /* Refuse settings that validation would reject, since they overrun the tables */
  if (lgz_k_index(direct.k) < 0 || direct.f < 0 || direct.f >= direct.k ||
      direct.half_iters < 1 || direct.half_iters > LGZ_HI_MAX || direct.window < 16 ||
      direct.window > 64 || (direct.window & 1) || direct.f1 < 0 || direct.f2 < 0) {
    fprintf(stderr, "lgz_model: decoder settings out of range (K=%d F=%d H=%d W=%d)\n",
            direct.k, direct.f, direct.half_iters, direct.window);
    return 0;
  }
  direct.f1 %= direct.k;
  direct.f2 %= direct.k;
  return lgz_dec_run(&direct);
}

int lgz_model_lanes(void) { return lgz_dec_lanes(); }

int lgz_model_llr(int stream, int pos) {
  if (stream < 0 || stream > 2 || pos < 0 || pos >= LGZ_POS_MAX) return 0;
  return lgz_dec_llr[stream][pos];
}

int lgz_model_half_iters(void) { return lgz_dec_done(); }
int lgz_model_apr(int half_iter, int pos) { return lgz_dec_apr(half_iter, pos); }
int lgz_model_ext(int half_iter, int pos) { return lgz_dec_ext(half_iter, pos); }
int lgz_model_app(int half_iter, int pos) { return lgz_dec_app(half_iter, pos); }
int lgz_model_hard(int half_iter, int pos) { return lgz_dec_hard(half_iter, pos); }
int lgz_model_crc_pass(int half_iter) { return lgz_dec_cb_pass(half_iter); }
int lgz_model_tb_pass(int half_iter) { return lgz_dec_tb_pass(half_iter); }
int lgz_model_conflict(void) { return lgz_dec_conflict(); }
int lgz_model_cycles(void) { return lgz_dec_cycles(); }

void lgz_model_hard_block(int half_iter, unsigned char *bits) {
  for (int pos = 0; pos < LGZ_K_MAX; pos++) bits[pos] = (unsigned char)lgz_dec_hard(half_iter, pos);
}

int lgz_model_encode(int k, const unsigned char *bits, unsigned char *d0,
                     unsigned char *d1, unsigned char *d2) {
  if (lgz_k_index(k) < 0) return -1;
  lgz_enc_turbo(k, lgz_model_qpp_f1(k), lgz_model_qpp_f2(k), bits, d0, d1, d2);
  return 0;
}

/* Register map: kind, reset value and writable bits of one offset */
#define REG_UNMAPPED 0
#define REG_RO 1
#define REG_RW 2
#define REG_WO 3
#define REG_STAT 4

struct reg_entry {
  int addr;
  int kind;
  uint32_t reset;
  uint32_t writable;
};

static const struct reg_entry reg_table[] = {
    {0x000, REG_RO, 0x4C475A01u, 0},
    {0x008, REG_RO, 0x00000001u, 0},
    {0x00C, REG_RO, 0x00010002u, 0},
    {0x010, REG_WO, 0, 0},
    {0x014, REG_RO, 0, 0},
    {0x018, REG_RW, 0, 0x0000FFFFu},
    {0x01C, REG_RW, 0, 0x800007FFu},
    {0x020, REG_RW, 0, 0x000000FFu},
    {0x024, REG_RW, 0, 0x800FFFFFu},
    {0x028, REG_RW, 0, 0x00FFFF03u},
    {0x02C, REG_RW, 0, 0x000003FFu},
    {0x030, REG_RW, 0, 0},
    {0x034, REG_RW, 0x00000001u, 0x0000000Fu},
    {0x038, REG_RW, 0x00000707u, 0x00000F0Fu},
    {0x300, REG_RO, 0, 0},
    {0x304, REG_RO, 0, 0},
    {0x308, REG_RO, 0, 0},
    {0x30C, REG_WO, 0, 0},
};

/* Page request streams: four per decoder pipeline and two of the encoder */
int lgz_model_pr_capacity(int dec_num) { return 4 * dec_num + 2; }

/* Tell whether a write of a whole word is refused for its value */
int lgz_model_reg_refused(int dec_num, int addr, int value) {
  int low = value & 0xF;
  int high = (value >> 8) & 0xF;
  addr &= 0xFFC;
  if (addr == 0x034) return low == 0 || low > lgz_model_pr_capacity(dec_num);
  if (addr == 0x038) return low == 0 || low > 14 || high == 0 || high > 14;
  return 0;
}

/* Tell whether a tag names a page request stream of the build */
int lgz_model_pr_tag_valid(int dec_num, int tag) {
  if (tag >= 0 && tag <= 5) return 1;
  return dec_num > 1 && tag >= 8 && tag <= 11;
}

int lgz_model_reg(int dec_num, int addr, int *reset, int *writable) {
  *reset = 0;
  *writable = 0;
  addr &= 0xFFC;

  /* Constant capabilities: 8 work queues, the pipelines, the encoder and
     the page request capacity */
  if (addr == 0x004) {
    *reset = 8 | (dec_num << 8) | (1 << 16) | (lgz_model_pr_capacity(dec_num) << 20);
    return REG_RO;
  }

  /* Work-queue blocks of 16 bytes */
  if (addr >= 0x100 && addr < 0x180) {
    static const uint32_t wq_writable[3] = {0x0000FF07u, 0x000003FFu, 0x00FFFFFFu};
    int word = (addr & 0xF) >> 2;
    if (word == 3) return REG_RO;
    *writable = (int)wq_writable[word];
    return REG_RW;
  }

  /* Statistics, then those of each decoder pipeline that the build has */
  if (addr >= 0x200 && addr <= 0x228) return REG_STAT;
  if (addr >= 0x240 && addr < 0x240 + 8 * dec_num) return REG_STAT;

  for (size_t i = 0; i < sizeof reg_table / sizeof reg_table[0]; i++) {
    if (reg_table[i].addr != addr) continue;
    *reset = (int)reg_table[i].reset;
    *writable = (int)reg_table[i].writable;
    return reg_table[i].kind;
  }
  return REG_UNMAPPED;
}
