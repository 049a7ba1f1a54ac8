/* Reference model self-test */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lgz_model.h"
#include "lgz_model_util.h"

static int failures;
static int checks;

static void check(int condition, const char *what, long long expected,
                  long long seen) {
  checks++;
  if (condition) return;
  failures++;
  if (failures <= 40)
    printf("  FAIL %s: expected %lld, seen %lld\n", what, expected, seen);
}

static void check_eq(const char *what, long long expected, long long seen) {
  check(expected == seen, what, expected, seen);
}

static uint32_t rng_state = 12345u;

static uint32_t rng(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
}

struct job {
  int opcode, overlap, out_llr, harq_in, harq_out, stop;
  int tb, tb_first, tb_last, cb_crc24b, crc_attach, tb_ctx, block_on_fault;
  int k, f, half_iters, f1, f2, e, window, k0, ncb;
  uint32_t tag;
  long long in_addr, harq_addr, out_addr, rec_addr;
};

static struct job job_default(int k) {
  struct job j;
  memset(&j, 0, sizeof j);
  j.opcode = 1;
  j.k = k;
  j.half_iters = 8;
  j.f1 = lgz_model_qpp_f1(k);
  j.f2 = lgz_model_qpp_f2(k);
  j.e = 3 * k + 12;
  j.window = 32;
  j.ncb = 3 * 32 * ((k + 4 + 31) / 32);
  j.tag = 0xC0DE0000u | (uint32_t)k;
  j.in_addr = 0x100000;
  j.harq_addr = 0x200000;
  j.out_addr = 0x300000;
  j.rec_addr = 0x400040;
  return j;
}

static void job_load(const struct job *j) {
  uint32_t w[16];
  memset(w, 0, sizeof w);
  w[0] = (uint32_t)j->opcode | (uint32_t)j->overlap << 8 |
         (uint32_t)j->out_llr << 9 | (uint32_t)j->harq_in << 10 |
         (uint32_t)j->harq_out << 11 | (uint32_t)j->block_on_fault << 13 |
         (uint32_t)j->stop << 16 |
         (uint32_t)j->tb_first << 18 | (uint32_t)j->tb_last << 19 |
         (uint32_t)j->cb_crc24b << 20 | (uint32_t)j->crc_attach << 21 |
         (uint32_t)j->tb << 22 |
         (uint32_t)j->tb_ctx << 24;
  w[1] = (uint32_t)j->k | (uint32_t)j->f << 16 | (uint32_t)j->half_iters << 24;
  w[2] = (uint32_t)j->f1 | (uint32_t)j->f2 << 16;
  w[3] = (uint32_t)j->e | (uint32_t)j->window << 24;
  w[4] = (uint32_t)j->k0 | (uint32_t)j->ncb << 16;
  w[6] = j->tag;
  w[8] = (uint32_t)j->in_addr;
  w[9] = (uint32_t)(j->in_addr >> 32);
  w[10] = (uint32_t)j->harq_addr;
  w[11] = (uint32_t)(j->harq_addr >> 32);
  w[12] = (uint32_t)j->out_addr;
  w[13] = (uint32_t)(j->out_addr >> 32);
  w[14] = (uint32_t)j->rec_addr;
  w[15] = (uint32_t)(j->rec_addr >> 32);
  for (int i = 0; i < 16; i++) lgz_model_set_desc_word(i, (int)w[i]);
}

/* Encoder cycle function, written out from its table: groups of output
   words, doubled for each halving of n below 64 when the job copies */
static int enc_cycles_expected(int k, int f, int e, int ncb) {
  int rows = k / 32 + 1;
  int dummies = (28 - k % 32 + 32) % 32;
  int nulls = dummies + f;
  int used = ncb <= 32 * rows ? nulls : 2 * nulls + dummies;
  int n = ncb > used ? ncb - used : 1;
  int groups = (e + 63) / 64;
  int cycles = (k + 4 + 7) / 8;
  if (rows >= 64) return cycles + groups;
  if (e <= n) return cycles + groups + 64;
  static const int limits[5] = {64, 16, 8, 4, 2};
  for (int i = 0; i < 5; i++)
    if (n < limits[i]) groups *= 2;
  return cycles + groups + ncb / 64 + 64;
}

/* CRC known answers */
static void test_crc(void) {
  unsigned char bits[6200];
  printf("crc: known answers and codeword property\n");

  /* Derive x^24 and x^25 modulo each generator by hand */
  bits[0] = 1;
  check_eq("crc24a of 1", 0x864CFB, lgz_model_crc24(0, bits, 1));
  check_eq("crc24b of 1", 0x800063, lgz_model_crc24(1, bits, 1));
  bits[1] = 0;
  check_eq("crc24a of 10", 0x8AD50D, lgz_model_crc24(0, bits, 2));
  check_eq("crc24b of 10", 0x8000A5, lgz_model_crc24(1, bits, 2));
  memset(bits, 0, sizeof bits);
  check_eq("crc24a of zeros", 0, lgz_model_crc24(0, bits, 100));

  /* Append the parity and expect a zero remainder */
  for (int trial = 0; trial < 50; trial++) {
    int length = 1 + (int)(rng() % 6000);
    for (int which = 0; which < 2; which++) {
      for (int i = 0; i < length; i++) bits[i] = rng() & 1;
      int crc = lgz_model_crc24(which, bits, length);
      for (int t = 0; t < 24; t++) bits[length + t] = (crc >> (23 - t)) & 1;
      check_eq("crc of codeword", 0, lgz_model_crc24(which, bits, length + 24));
    }
  }
}

/* Table of sizes and the QPP property for every size */
static void test_qpp(void) {
  static int seen[6144];
  printf("qpp: 188 sizes, permutation and contention-free banks\n");
  check_eq("size 0", 40, lgz_model_k_size(0));
  check_eq("size 59", 512, lgz_model_k_size(59));
  check_eq("size 60", 528, lgz_model_k_size(60));
  check_eq("size 91", 1024, lgz_model_k_size(91));
  check_eq("size 92", 1056, lgz_model_k_size(92));
  check_eq("size 123", 2048, lgz_model_k_size(123));
  check_eq("size 124", 2112, lgz_model_k_size(124));
  check_eq("size 187", 6144, lgz_model_k_size(187));
  check_eq("size 188", -1, lgz_model_k_size(188));
  check_eq("f1 of 40", 3, lgz_model_qpp_f1(40));
  check_eq("f2 of 40", 10, lgz_model_qpp_f2(40));
  check_eq("f1 of 6144", 263, lgz_model_qpp_f1(6144));
  check_eq("f2 of 6144", 480, lgz_model_qpp_f2(6144));
  check_eq("f1 of 44", -1, lgz_model_qpp_f1(44));

  int sizes = 0;
  for (int k = 1; k <= 6200; k++) {
    if (lgz_model_qpp_f1(k) < 0) continue;
    sizes++;
    long long f1 = lgz_model_qpp_f1(k);
    long long f2 = lgz_model_qpp_f2(k);
    int lanes = k % 32 == 0 ? 16 : (k % 16 == 0 ? 8 : 4);
    int sub = k / lanes;
    int bad_perm = 0;
    int bad_bank = 0;
    int bad_parity = 0;
    memset(seen, 0, sizeof seen);
    for (long long x = 0; x < k; x++) {
      int p = (int)((f1 * x + f2 * x % k * x) % k);
      if (seen[p]++) bad_perm++;
      if ((p & 1) != (x & 1)) bad_parity++;
    }
    for (int r = 0; r < sub; r++) {
      unsigned used = 0;
      for (int lane = 0; lane < lanes; lane++) {
        long long x = (long long)lane * sub + r;
        int p = (int)((f1 * x + f2 * x % k * x) % k);
        if (used & (1u << (p / sub))) bad_bank++;
        used |= 1u << (p / sub);
      }
    }
    char what[64];
    snprintf(what, sizeof what, "K=%d repeated positions", k);
    check_eq(what, 0, bad_perm);
    snprintf(what, sizeof what, "K=%d bank conflicts", k);
    check_eq(what, 0, bad_bank);
    snprintf(what, sizeof what, "K=%d parity changes", k);
    check_eq(what, 0, bad_parity);
    check(lanes * sub == k && sub % 2 == 0, "K/P even", 0, k);
  }
  check_eq("LTE sizes", 188, sizes);
}

/* Validation codes in check order */
static void test_validation(void) {
  struct job j;
  printf("validation: every check code\n");
  lgz_model_reset();

#define EXPECT_CODE(code, what)                                    \
  do {                                                             \
    job_load(&j);                                                  \
    check_eq(what, (code) ? (1 << 8) | (code) : 0, lgz_model_validate_for(7)); \
  } while (0)

  j = job_default(6144);
  EXPECT_CODE(0, "valid decode");
  j.opcode = 2;
  EXPECT_CODE(0, "valid encode");
  j.opcode = 3;
  EXPECT_CODE(1, "opcode 3");
  j = job_default(6144);
  j.k = 6100;
  EXPECT_CODE(2, "K 6100");
  j.k = 0;
  EXPECT_CODE(2, "K 0");
  j = job_default(40);
  j.f = 40;
  EXPECT_CODE(3, "F = K");
  j = job_default(1024);
  j.f = 63;
  EXPECT_CODE(0, "F 63");
  j.e = 0;
  EXPECT_CODE(4, "E 0");
  j = job_default(40);
  j.ncb = 0;
  EXPECT_CODE(5, "Ncb 0");
  j.ncb = 193;
  EXPECT_CODE(5, "Ncb 3 K_Pi + 1");
  j.ncb = 192;
  EXPECT_CODE(0, "Ncb 3 K_Pi");

  /* K=40 has 20 dummies, and w_0 is a dummy while w_1 is d0[12] */
  j.ncb = 1;
  EXPECT_CODE(6, "Ncb 1 all NULL");
  j.ncb = 2;
  EXPECT_CODE(0, "Ncb 2 one position");
  j.k0 = 2;
  EXPECT_CODE(7, "k0 = Ncb");
  j = job_default(40);
  j.half_iters = 1;
  EXPECT_CODE(8, "H 1");
  j.half_iters = 17;
  EXPECT_CODE(8, "H 17");
  j.half_iters = 16;
  EXPECT_CODE(0, "H 16");
  j.window = 15;
  EXPECT_CODE(9, "W 15");
  j.window = 14;
  EXPECT_CODE(9, "W 14");
  j.window = 66;
  EXPECT_CODE(9, "W 66");
  j.window = 64;
  EXPECT_CODE(0, "W 64");
  j = job_default(40);
  job_load(&j);
  lgz_model_set_desc_word(7, 1);
  check_eq("reserved word 7", (1 << 8) | 10, lgz_model_validate_for(7));
  lgz_model_set_desc_word(7, 0);
  lgz_model_set_desc_word(0, 0x00102001);
  check_eq("bit 13 is block_on_fault, not reserved", (1 << 8) | 14, lgz_model_validate_on(7, 3));
  lgz_model_set_desc_word(0, 0x00004001);
  check_eq("reserved bit 14", (1 << 8) | 10, lgz_model_validate_for(7));
  j.stop = 3;
  EXPECT_CODE(11, "stop 3");
  j.stop = 2;
  EXPECT_CODE(11, "stop 2 without tb");
  j.tb = 1;
  j.tb_first = 1;
  EXPECT_CODE(11, "stop 2 without tb_last");
  j.tb_last = 1;
  EXPECT_CODE(0, "stop 2 on a single-CB TB");
  j = job_default(40);
  j.tb = 1;
  EXPECT_CODE(12, "middle CB on closed context");
  j.tb = 0;
  j.tb_first = 1;
  EXPECT_CODE(12, "tb_first without tb");
  j.tb_first = 0;
  j.tb_last = 1;
  EXPECT_CODE(12, "tb_last without tb");
  j = job_default(40);
  j.f1 = 40;
  EXPECT_CODE(13, "f1 = K");
  j.f1 = 3;
  j.f2 = 41;
  EXPECT_CODE(13, "f2 > K");

  /* An earlier check wins over a later one */
  j = job_default(40);
  j.f = 63;
  j.half_iters = 0;
  EXPECT_CODE(3, "F before H");
#undef EXPECT_CODE
}

/* TB contexts across runs */
static void test_contexts(void) {
  struct job j = job_default(40);
  printf("contexts: open, owner and close\n");
  lgz_model_reset();
  j.e = 132;
  j.tb_ctx = 5;
  j.tb = 1;
  j.tb_first = 1;
  job_load(&j);
  check_eq("first CB", 0, lgz_model_run(7, 1));
  j.tb_first = 1;
  job_load(&j);
  check_eq("second first CB", 1, lgz_model_run(7, 1));
  check_eq("second first CB field", (1u << 31) | (12u << 8) | 1u, (uint32_t)lgz_model_rec_word(0));
  j.tb = 0;
  j.tb_first = 0;
  job_load(&j);
  check_eq("standalone CB on the same context", 0, lgz_model_run(8, 1));
  j.tb = 1;
  job_load(&j);
  check_eq("middle CB of another PASID", 1, lgz_model_run(8, 1));
  check_eq("middle CB of owner", 0, lgz_model_run(7, 1));
  j.tb_last = 1;
  job_load(&j);
  check_eq("last CB", 0, lgz_model_run(7, 1));
  check_eq("after last CB", 1, lgz_model_run(7, 1));
  j.tb_first = 1;
  job_load(&j);
  check_eq("single CB TB", 0, lgz_model_run(8, 2));
  check_eq("second single CB TB", 0, lgz_model_run(9, 2));
}

/* Encode a payload with the model's encoder job, return its E bits */
static void encode_job(struct job j, const unsigned char *payload_bytes,
                       int payload_len, unsigned char *coded) {
  j.opcode = 2;
  j.overlap = j.out_llr = j.harq_in = j.harq_out = j.stop = 0;
  j.tb = j.tb_first = j.tb_last = j.tb_ctx = 0;
  j.out_addr = 0x500000;
  lgz_model_mem_write_block(3, j.in_addr, payload_bytes, payload_len);
  job_load(&j);
  int status = lgz_model_run(3, 0);
  check_eq("encode status", 0, status);
  lgz_model_mem_read_block(3, j.out_addr, coded, (j.e + 7) / 8);
}

/* Map coded bits to LLRs of a given size with occasional sign errors */
static void write_llrs(int pasid, long long addr, const unsigned char *coded,
                       int e, int size, int flip_every) {
  for (int i = 0; i < e; i++) {
    int bit = (coded[i / 8] >> (i % 8)) & 1;
    int value = bit ? -size : size;
    if (flip_every && (int)(rng() % (unsigned)flip_every) == 0) value = -value / 2;
    lgz_model_mem_write8(pasid, addr + i, value & 0xFF);
  }
}

/* Encoder, channel at high SNR and decoder give back the payload */
static void test_round_trip(void) {
  static const int sizes[] = {40, 48, 56, 104, 512, 528, 1008, 1024, 1056,
                              2048, 2112, 4032, 6144};
  static unsigned char payload[800];
  static unsigned char coded[20000];
  static unsigned char output[6200];
  printf("round trip: encode, rate match, dematch, decode\n");
  lgz_model_reset();

  for (unsigned n = 0; n < sizeof sizes / sizeof sizes[0]; n++) {
    for (int variant = 0; variant < 4; variant++) {
      int k = sizes[n];
      struct job j = job_default(k);
      j.f = variant == 1 ? (k > 63 ? 61 : 13) : (variant == 3 ? 8 : 0);
      j.overlap = variant & 1;
      j.out_llr = variant == 2;
      j.window = 16 + 8 * variant * 2;
      j.half_iters = 10;
      if (variant == 3) {
        j.e = (k * 10 + 8) / 9;
        j.k0 = 2 * ((k + 4 + 31) / 32);
      }
      int payload_bits = k - j.f;
      for (int i = 0; i < (payload_bits + 7) / 8; i++) payload[i] = rng() & 0xFF;
      if (payload_bits % 8) payload[payload_bits / 8] &= (1 << (payload_bits % 8)) - 1;
      encode_job(j, payload, (payload_bits + 7) / 8, coded);
      write_llrs(4, j.in_addr, coded, j.e, 40, variant == 3 ? 0 : 40);
      job_load(&j);
      int status = lgz_model_run(4, 6);
      char what[80];
      snprintf(what, sizeof what, "K=%d variant %d status", k, variant);
      check_eq(what, 0, status);
      int out_len = j.out_llr ? payload_bits : (payload_bits + 7) / 8;
      snprintf(what, sizeof what, "K=%d variant %d output bytes", k, variant);
      check_eq(what, out_len, lgz_model_out_bytes());
      lgz_model_mem_read_block(4, j.out_addr, output, out_len);
      int errors = 0;
      for (int i = 0; i < payload_bits; i++) {
        int bit = (payload[i / 8] >> (i % 8)) & 1;
        int seen = j.out_llr ? ((signed char)output[i] < 0) : ((output[i / 8] >> (i % 8)) & 1);
        errors += bit != seen;
      }
      snprintf(what, sizeof what, "K=%d variant %d bit errors", k, variant);
      check_eq(what, 0, errors);
      if (!j.out_llr && payload_bits % 8) {
        snprintf(what, sizeof what, "K=%d variant %d unused bits", k, variant);
        check_eq(what, 0, output[payload_bits / 8] >> (payload_bits % 8));
      }
    }
  }
}


/* Bitwise CRC24A over one bit per byte, first bit highest */
static uint32_t crc24a_bits(const unsigned char *bits, int count) {
  uint32_t crc = 0;
  for (int i = 0; i < count; i++) {
    int feedback = ((crc >> 23) & 1) ^ bits[i];
    crc = (crc << 1) & 0xFFFFFFu;
    if (feedback) crc ^= 0x864CFBu;
  }
  return crc;
}

/* A two-CB transport block whose TB CRC24A closes the second CB */
struct tb_pair {
  struct job first;
  struct job last;
};

static struct tb_pair tb_pair_build(int pasid, int ctx) {
  static unsigned char bits[80];
  static unsigned char payload[8];
  static unsigned char coded[512];
  struct tb_pair pair;
  for (int i = 0; i < 56; i++) bits[i] = rng() & 1;
  uint32_t crc = crc24a_bits(bits, 56);
  for (int t = 0; t < 24; t++) bits[56 + t] = (crc >> (23 - t)) & 1;

  for (int n = 0; n < 2; n++) {
    struct job j = job_default(40);
    j.in_addr = 0x600000 + 0x1000 * n;
    j.out_addr = 0x610000 + 0x1000 * n;
    j.rec_addr = 0x620000 + 0x40 * n;
    j.e = 132;
    memset(payload, 0, sizeof payload);
    for (int i = 0; i < 40; i++) payload[i / 8] |= (unsigned char)(bits[40 * n + i] << (i % 8));
    encode_job(j, payload, 5, coded);
    write_llrs(pasid, j.in_addr, coded, j.e, 60, 0);
    j.tb = 1;
    j.tb_ctx = ctx;
    j.tb_first = n == 0;
    j.tb_last = n == 1;
    j.half_iters = 4;
    if (n) pair.last = j;
    else pair.first = j;
  }
  return pair;
}

/* Run the last CB and return its tb_crc_pass flag, or -1 when it is not OK */
static int tb_last_pass(const struct tb_pair *pair, int pasid) {
  job_load(&pair->last);
  if (lgz_model_run(pasid, 1) != 0) return -1;
  return (lgz_model_rec_word(0) >> 17) & 1;
}

/* Context events: fold on OK, settle on every other end, none for DESC_ERROR */
static void test_context_events(void) {
  const int pasid = 21;
  struct tb_pair pair;
  printf("context events: fold, settle and reads of a last CB\n");
  lgz_model_reset();

  /* Both CBs end well, so the TB check passes */
  pair = tb_pair_build(pasid, 3);
  job_load(&pair.first);
  check_eq("first CB OK", 0, lgz_model_run(pasid, 1));
  check_eq("last CB after an OK first CB", 1, tb_last_pass(&pair, pasid));

  /* A first CB that faults on its output has decoded, but must not fold */
  pair = tb_pair_build(pasid, 3);
  pair.first.out_addr = 0x6F0000;
  lgz_model_deny_page(pasid, 0x6F0);
  job_load(&pair.first);
  check_eq("first CB output fault", 2, lgz_model_run(pasid, 1));
  check_eq("last CB after an output fault", 0, tb_last_pass(&pair, pasid));

  /* The same with a bus error on the output stream */
  pair = tb_pair_build(pasid, 3);
  job_load(&pair.first);
  check_eq("first CB output bus error", 3, lgz_model_run_end(pasid, 1, 3, 4));
  check_eq("bus error record", (1u << 31) | (4u << 8) | 3u, (uint32_t)lgz_model_rec_word(0));
  check_eq("last CB after an output bus error", 0, tb_last_pass(&pair, pasid));

  /* An aborted first CB has opened the context but never folds */
  pair = tb_pair_build(pasid, 3);
  job_load(&pair.first);
  check_eq("first CB aborted", 4, lgz_model_run_end(pasid, 1, 4, 0));
  check_eq("aborted record", (1u << 31) | 4u, (uint32_t)lgz_model_rec_word(0));
  check_eq("aborted record bytes", 0, lgz_model_rec_word(1));
  check_eq("last CB after an aborted first CB", 0, tb_last_pass(&pair, pasid));

  /* An OK first CB after a settled one starts from zero again */
  pair = tb_pair_build(pasid, 3);
  job_load(&pair.first);
  check_eq("first CB OK again", 0, lgz_model_run(pasid, 1));
  check_eq("last CB passes again", 1, tb_last_pass(&pair, pasid));

  /* A first CB refused in validation has no event and opens nothing */
  pair = tb_pair_build(pasid, 3);
  pair.first.window = 3;
  job_load(&pair.first);
  check_eq("first CB refused", 1, lgz_model_run(pasid, 1));
  check_eq("last CB without an open context", -1, tb_last_pass(&pair, pasid));
  check_eq("last CB code", (1u << 31) | (12u << 8) | 1u, (uint32_t)lgz_model_rec_word(0));

  /* An abort of the row closes the PASID's contexts */
  pair = tb_pair_build(pasid, 7);
  job_load(&pair.first);
  check_eq("first CB before the row abort", 0, lgz_model_run(pasid, 1));
  lgz_model_close_contexts(pasid + 1);
  check_eq("other PASID's abort keeps the context", 1, tb_last_pass(&pair, pasid));
  job_load(&pair.first);
  check_eq("first CB again", 0, lgz_model_run(pasid, 1));
  lgz_model_close_contexts(pasid);
  check_eq("last CB after the row abort", -1, tb_last_pass(&pair, pasid));

  /* A CB that the row abort ends opens nothing, and after the next command it does */
  job_load(&pair.first);
  check_eq("first CB ended by the row abort", 4, lgz_model_run_end(pasid, 1, 4, 0));
  check_eq("last CB while the row is blocked", -1, tb_last_pass(&pair, pasid));
  lgz_model_release_rows();
  pair = tb_pair_build(pasid, 11);
  job_load(&pair.first);
  check_eq("first CB ended by a work-queue abort", 4, lgz_model_run_end(pasid, 1, 4, 0));
  check_eq("last CB after a queue abort of the first", 0, tb_last_pass(&pair, pasid));

  /* A middle CB that is aborted leaves the first CB's fold in place */
  pair = tb_pair_build(pasid, 9);
  job_load(&pair.first);
  check_eq("first CB of three", 0, lgz_model_run(pasid, 1));
  struct job middle = pair.first;
  middle.tb_first = 0;
  job_load(&middle);
  check_eq("middle CB aborted", 4, lgz_model_run_end(pasid, 1, 4, 0));
  check_eq("last CB after an aborted middle CB", 1, tb_last_pass(&pair, pasid));
}

/* Register map of both builds */
static void test_registers(void) {
  int reset;
  int writable;
  printf("registers: constants and the statistics of each pipeline\n");
  check_eq("CAPS kind", 1, lgz_model_reg(2, 0x004, &reset, &writable));
  check_eq("CAPS, two pipelines", 0x00A10208, reset);
  lgz_model_reg(1, 0x004, &reset, &writable);
  check_eq("CAPS, one pipeline", 0x00610108, reset);
  lgz_model_reg(2, 0x00C, &reset, &writable);
  check_eq("VERSION", 0x00010002, reset);
  lgz_model_reg(2, 0x000, &reset, &writable);
  check_eq("ID", 0x4C475A01, reset);
  for (int dec_num = 1; dec_num <= 2; dec_num++) {
    for (int p = 0; p < 2; p++) {
      char what[64];
      int kind = p < dec_num ? 4 : 0;
      snprintf(what, sizeof what, "STAT_DEC_JOBS(%d), %d pipelines", p, dec_num);
      check_eq(what, kind, lgz_model_reg(dec_num, 0x240 + 8 * p, &reset, &writable));
      snprintf(what, sizeof what, "STAT_DEC_BUSY(%d), %d pipelines", p, dec_num);
      check_eq(what, kind, lgz_model_reg(dec_num, 0x244 + 8 * p, &reset, &writable));
    }
  }
  check_eq("STAT_PR_SENT", 4, lgz_model_reg(2, 0x224, &reset, &writable));
  check_eq("STAT_PR_FAILED", 4, lgz_model_reg(1, 0x228, &reset, &writable));
  check_eq("0x22C unmapped", 0, lgz_model_reg(2, 0x22C, &reset, &writable));
  check_eq("0x03C unmapped", 0, lgz_model_reg(2, 0x03C, &reset, &writable));
  check_eq("0x23C unmapped", 0, lgz_model_reg(2, 0x23C, &reset, &writable));
  check_eq("0x250 unmapped", 0, lgz_model_reg(2, 0x250, &reset, &writable));
  check_eq("WQ_QUANTUM(7)", 2, lgz_model_reg(2, 0x178, &reset, &writable));
  check_eq("WQ_QUANTUM writable", 0x00FFFFFF, writable);
  check_eq("WQ_DEPTH(3)", 1, lgz_model_reg(2, 0x13C, &reset, &writable));
  check_eq("0x180 unmapped", 0, lgz_model_reg(2, 0x180, &reset, &writable));
  check_eq("WQ_CFG(2)", 2, lgz_model_reg(2, 0x120, &reset, &writable));
  check_eq("WQ_CFG writable with pr_enable", 0x0000FF07, writable);

  /* Page request allocation and pools: reset values and refused writes */
  check_eq("PR_ALLOC", 2, lgz_model_reg(2, 0x034, &reset, &writable));
  check_eq("PR_ALLOC reset", 1, reset);
  check_eq("PR_ALLOC writable", 0xF, writable);
  check_eq("PR_POOL", 2, lgz_model_reg(1, 0x038, &reset, &writable));
  check_eq("PR_POOL reset", 0x707, reset);
  check_eq("PR_POOL writable", 0xF0F, writable);
  check_eq("capacity, two pipelines", 10, lgz_model_pr_capacity(2));
  check_eq("capacity, one pipeline", 6, lgz_model_pr_capacity(1));
  check_eq("PR_ALLOC 0 refused", 1, lgz_model_reg_refused(2, 0x034, 0));
  check_eq("PR_ALLOC 10 taken", 0, lgz_model_reg_refused(2, 0x034, 10));
  check_eq("PR_ALLOC 11 refused", 1, lgz_model_reg_refused(2, 0x034, 11));
  check_eq("PR_ALLOC 7 refused on one pipeline", 1, lgz_model_reg_refused(1, 0x034, 7));
  check_eq("PR_ALLOC 0 under set high bits refused", 1, lgz_model_reg_refused(1, 0x034, 0xFFF0));
  check_eq("PR_ALLOC 6 with high bits", 0, lgz_model_reg_refused(1, 0x036, 0xFFFFFFF6));
  check_eq("PR_POOL 14, 14 taken", 0, lgz_model_reg_refused(2, 0x038, 0x0E0E));
  check_eq("PR_POOL 15 refused", 1, lgz_model_reg_refused(2, 0x038, 0x0E0F));
  check_eq("PR_POOL encoder 0 refused", 1, lgz_model_reg_refused(2, 0x038, 0x0007));
  check_eq("SALT_PERIOD never refused", 0, lgz_model_reg_refused(2, 0x018, 0));
  for (int tag = 0; tag < 16; tag++) {
    char what[64];
    snprintf(what, sizeof what, "tag %d, two pipelines", tag);
    check_eq(what, tag <= 5 || (tag >= 8 && tag <= 11), lgz_model_pr_tag_valid(2, tag));
    snprintf(what, sizeof what, "tag %d, one pipeline", tag);
    check_eq(what, tag <= 5, lgz_model_pr_tag_valid(1, tag));
  }
}

/* Encode-only and decode-only checks */
static void test_encode_validation(void) {
  static const char *names[] = {"overlap", "out_llr", "harq_in", "harq_out", "stop 1",
                                "stop 2", "tb_first", "tb_last", "tb", "tb_ctx 1",
                                "tb_ctx 8"};
  static const uint32_t bits[] = {1u << 8, 1u << 9, 1u << 10, 1u << 11, 1u << 16,
                                  2u << 16, 1u << 18, 1u << 19, 1u << 22, 1u << 24,
                                  8u << 24};
  struct job j;
  char what[80];
  printf("encode validation: CRC attach, H, W and decode-only bits\n");
  lgz_model_reset();

#define EXPECT_CODE(code, what)                                    \
  do {                                                             \
    job_load(&j);                                                  \
    check_eq(what, (code) ? (1 << 8) | (code) : 0, lgz_model_validate_for(7)); \
  } while (0)

  /* CRC attach needs one payload bit */
  j = job_default(40);
  j.opcode = 2;
  j.crc_attach = 1;
  j.f = 15;
  EXPECT_CODE(0, "encode K=40 F=15 with CRC attach");
  j.f = 16;
  EXPECT_CODE(3, "encode K=40 F=16 with CRC attach");
  j.cb_crc24b = 1;
  EXPECT_CODE(3, "encode K=40 F=16 with CRC24B attach");
  j.crc_attach = 0;
  EXPECT_CODE(0, "encode K=40 F=16 without CRC attach");
  j.f = 39;
  EXPECT_CODE(0, "encode K=40 F=39");
  j.f = 40;
  EXPECT_CODE(3, "encode F = K");
  j = job_default(40);
  j.crc_attach = 1;
  j.f = 20;
  EXPECT_CODE(0, "decode ignores crc_attach");
  j = job_default(6144);
  j.opcode = 2;
  j.crc_attach = 1;
  j.f = 63;
  EXPECT_CODE(0, "encode K=6144 F=63 with CRC attach");

  /* H and W are not read by an encode job */
  j = job_default(40);
  j.opcode = 2;
  j.half_iters = 0;
  j.window = 0;
  EXPECT_CODE(0, "encode H 0 W 0");
  j.half_iters = 31;
  j.window = 127;
  EXPECT_CODE(0, "encode H 31 W 127");
  j.opcode = 1;
  EXPECT_CODE(8, "decode H 31");
  j.half_iters = 8;
  EXPECT_CODE(9, "decode W 127");

  /* Every decode-only bit of an encode job is check 10 */
  for (unsigned n = 0; n < sizeof bits / sizeof bits[0]; n++) {
    j = job_default(40);
    j.opcode = 2;
    job_load(&j);
    lgz_model_set_desc_word(0, (int)(2u | bits[n]));
    snprintf(what, sizeof what, "encode with %s", names[n]);
    check_eq(what, (1 << 8) | 10, lgz_model_validate_for(7));
  }

  /* Check 10 comes after k0 and before stop and f1 */
  j = job_default(40);
  j.opcode = 2;
  j.k0 = j.ncb;
  j.stop = 3;
  EXPECT_CODE(7, "encode k0 before decode-only bits");
  j.k0 = 0;
  j.f1 = 40;
  EXPECT_CODE(10, "encode decode-only bits before f1");
  j.stop = 0;
  EXPECT_CODE(13, "encode f1 = K");

  /* Reserved bits still fail, and irq, cb_crc24b, vector are allowed */
  j = job_default(40);
  j.opcode = 2;
  j.cb_crc24b = 1;
  job_load(&j);
  lgz_model_set_desc_word(0, 2 | (1 << 12) | (1 << 20));
  lgz_model_set_desc_word(5, 0x7FF);
  check_eq("encode irq, cb_crc24b and vector", 0, lgz_model_validate_for(7));
  lgz_model_set_desc_word(0, 2 | (1 << 23));
  check_eq("encode reserved bit 23", (1 << 8) | 10, lgz_model_validate_for(7));
  lgz_model_set_desc_word(0, 2);
  lgz_model_set_desc_word(7, 4);
  check_eq("encode reserved word 7", (1 << 8) | 10, lgz_model_validate_for(7));

  /* An encode job with tb_first opens no context */
  j = job_default(40);
  j.opcode = 2;
  j.tb = 1;
  j.tb_first = 1;
  j.tb_ctx = 4;
  job_load(&j);
  check_eq("encode first CB status", 1, lgz_model_run(7, 3));
  check_eq("encode first CB word 0", (1u << 31) | (10u << 8) | 1u, (uint32_t)lgz_model_rec_word(0));
  j = job_default(40);
  j.tb = 1;
  j.tb_ctx = 4;
  EXPECT_CODE(12, "context still closed after the encode job");
  j.tb_first = 1;
  EXPECT_CODE(0, "context can be opened by a decode job");
  lgz_model_run(7, 3);
  j = job_default(40);
  j.opcode = 2;
  j.tb = 1;
  j.tb_last = 1;
  j.tb_ctx = 4;
  job_load(&j);
  check_eq("encode last CB status", 1, lgz_model_run(7, 3));
  j = job_default(40);
  j.tb = 1;
  j.tb_ctx = 4;
  EXPECT_CODE(0, "context still open after the encode job");
#undef EXPECT_CODE
}

/* Encode job records, CRC attach, repeats and faults */
static void test_encode_job(void) {
  static unsigned char payload[800];
  static unsigned char coded[20000];
  static unsigned char bits[6144];
  static unsigned char d0[6148], d1[6148], d2[6148];
  char what[96];
  printf("encode job: record, CRC attach, repeats and faults\n");
  lgz_model_reset();

  /* Record fields and output length for a few E */
  static const int cases[][3] = {{40, 132, 0}, {40, 30, 0}, {40, 1, 5}, {40, 1000, 77},
                                 {6144, 18444, 0}, {6144, 4000, 700}, {1056, 3180, 99},
                                 {512, 65535, 3}, {512, 131071, 1}};
  for (unsigned n = 0; n < sizeof cases / sizeof cases[0]; n++) {
    struct job j = job_default(cases[n][0]);
    int k = j.k;
    j.opcode = 2;
    j.e = cases[n][1];
    j.k0 = cases[n][2];
    j.out_addr = 0x600000;
    for (int i = 0; i < (k + 7) / 8; i++) payload[i] = rng() & 0xFF;
    lgz_model_mem_write_block(6, j.in_addr, payload, (k + 7) / 8);
    memset(coded, 0xA5, (size_t)(j.e + 7) / 8 + 8);
    lgz_model_mem_write_block(6, j.out_addr, coded, (j.e + 7) / 8 + 8);
    job_load(&j);
    snprintf(what, sizeof what, "K=%d E=%d cost", k, j.e);
    check_eq(what, enc_cycles_expected(k, j.f, j.e, j.ncb) + 24, lgz_model_cost());
    snprintf(what, sizeof what, "K=%d E=%d status", k, j.e);
    check_eq(what, 0, lgz_model_run(6, 2));
    snprintf(what, sizeof what, "K=%d E=%d word 0", k, j.e);
    check_eq(what, 1u << 31, (uint32_t)lgz_model_rec_word(0));
    snprintf(what, sizeof what, "K=%d E=%d bytes", k, j.e);
    check_eq(what, (j.e + 7) / 8, lgz_model_rec_word(1));
    check_eq(what, (j.e + 7) / 8, lgz_model_out_bytes());
    snprintf(what, sizeof what, "K=%d E=%d cycles", k, j.e);
    check_eq(what, enc_cycles_expected(k, j.f, j.e, j.ncb), lgz_model_rec_word(4));
    snprintf(what, sizeof what, "K=%d E=%d words 2, 3 and 7", k, j.e);
    check_eq(what, 0, lgz_model_rec_word(2) | lgz_model_rec_word(3) | lgz_model_rec_word(7));
    snprintf(what, sizeof what, "K=%d E=%d pasid and wq", k, j.e);
    check_eq(what, 6 | (2 << 24), lgz_model_rec_word(6));
    lgz_model_mem_read_block(6, j.out_addr, coded, (j.e + 7) / 8 + 8);
    snprintf(what, sizeof what, "K=%d E=%d unused bits", k, j.e);
    check_eq(what, 0, j.e % 8 ? coded[j.e / 8] >> (j.e % 8) : 0);
    snprintf(what, sizeof what, "K=%d E=%d byte past the output", k, j.e);
    check_eq(what, 0xA5, coded[(j.e + 7) / 8]);
  }

  /* The systematic stream at k0 = 0, no filler: w starts with v0 */
  {
    struct job j = job_default(6144);
    int rows = (6144 + 4 + 31) / 32;
    j.opcode = 2;
    j.e = 100;
    j.out_addr = 0x600000;
    for (int i = 0; i < 768; i++) payload[i] = rng() & 0xFF;
    lgz_model_mem_write_block(6, j.in_addr, payload, 768);
    job_load(&j);
    check_eq("systematic run status", 0, lgz_model_run(6, 2));
    lgz_model_mem_read_block(6, j.out_addr, coded, 13);
    /* Column 0 of the matrix holds d0 at 32 r - ND, ND = 28 */
    int wrong = 0;
    for (int r = 1; r < 100 && r < rows; r++) {
      int pos = 32 * r - 28;
      int expected = (payload[pos / 8] >> (pos % 8)) & 1;
      wrong += ((coded[(r - 1) / 8] >> ((r - 1) % 8)) & 1) != expected;
    }
    check_eq("first column is systematic", 0, wrong);
  }

  /* Repeats: with k0 = 0 the output is periodic in N' */
  {
    struct job j = job_default(40);
    int period = 3 * 44 - 0;
    j.opcode = 2;
    j.e = 3 * period + 11;
    j.out_addr = 0x600000;
    lgz_model_mem_write_block(6, j.in_addr, payload, 5);
    job_load(&j);
    check_eq("repeat status", 0, lgz_model_run(6, 2));
    lgz_model_mem_read_block(6, j.out_addr, coded, (j.e + 7) / 8);
    int wrong = 0;
    for (int i = period; i < j.e; i++)
      wrong += ((coded[i / 8] >> (i % 8)) & 1) != ((coded[(i - period) / 8] >> ((i - period) % 8)) & 1);
    check_eq("repeats follow the circular buffer", 0, wrong);
  }

  /* CRC attach: the code block ends with the CRC of the payload */
  for (int which = 0; which < 2; which++) {
    for (int trial = 0; trial < 3; trial++) {
      int k = trial == 0 ? 40 : (trial == 1 ? 1056 : 6144);
      int f = trial == 0 ? 15 : (trial == 1 ? 27 : 0);
      int length = k - f - 24;
      struct job j = job_default(k);
      j.opcode = 2;
      j.f = f;
      j.crc_attach = 1;
      j.cb_crc24b = which;
      j.e = 3 * (k + 4);
      j.out_addr = 0x600000;
      for (int i = 0; i < (length + 7) / 8; i++) payload[i] = rng() & 0xFF;
      lgz_model_mem_write_block(6, j.in_addr, payload, (length + 7) / 8);
      job_load(&j);
      snprintf(what, sizeof what, "CRC%s attach K=%d status", which ? "24B" : "24A", k);
      check_eq(what, 0, lgz_model_run(6, 2));
      lgz_model_mem_read_block(6, j.out_addr, coded, (j.e + 7) / 8);

      /* Rebuild the code block and compare the systematic stream */
      memset(bits, 0, sizeof bits);
      for (int i = 0; i < length; i++) bits[f + i] = (payload[i / 8] >> (i % 8)) & 1;
      int crc = lgz_model_crc24(which, bits + f, length);
      for (int t = 0; t < 24; t++) bits[k - 24 + t] = (crc >> (23 - t)) & 1;
      check_eq("whole block CRC is zero", 0, lgz_model_crc24(which, bits, k));
      lgz_model_encode(k, bits, d0, d1, d2);

      /* Decode the output with the CB CRC stop rule */
      write_llrs(6, 0x700000, coded, j.e, 60, 0);
      struct job d = job_default(k);
      d.f = f;
      d.e = j.e;
      d.in_addr = 0x700000;
      d.out_addr = 0x780000;
      d.stop = which ? 1 : 0;
      d.cb_crc24b = which;
      d.half_iters = 4;
      job_load(&d);
      snprintf(what, sizeof what, "CRC%s attach K=%d decode status", which ? "24B" : "24A", k);
      check_eq(what, 0, lgz_model_run(6, 3));
      if (which) {
        snprintf(what, sizeof what, "CRC24B attach K=%d passes at once", k);
        check_eq(what, (1u << 31) | (1u << 24) | (1u << 16),
                 (uint32_t)lgz_model_rec_word(0));
      }
      int wrong = 0;
      for (int i = 0; i < k - f; i++) {
        int seen = (lgz_model_mem_read8(6, d.out_addr + i / 8) >> (i % 8)) & 1;
        wrong += seen != bits[f + i];
      }
      snprintf(what, sizeof what, "CRC%s attach K=%d decoded block", which ? "24B" : "24A", k);
      check_eq(what, 0, wrong);
    }
  }

  /* Faults: input stream 1, output stream 4, no output after an input fault */
  {
    struct job j = job_default(6144);
    j.opcode = 2;
    j.in_addr = 0x8FF000 + 4000;
    j.out_addr = 0x920000;
    j.e = 18444;
    lgz_model_deny_page(6, 0x900);
    memset(coded, 0x5A, 2400);
    lgz_model_mem_write_block(6, j.out_addr, coded, 2400);
    job_load(&j);
    check_eq("encode input fault status", 2, lgz_model_run(6, 1));
    check_eq("encode input fault word 0", (1u << 31) | (1u << 8) | 2u,
             (uint32_t)lgz_model_rec_word(0));
    check_eq("encode input fault bytes", 96, lgz_model_rec_word(1));
    check_eq("encode input fault address", 0x900000, lgz_model_rec_word(2));
    check_eq("encode input fault cycles", 0, lgz_model_rec_word(4));
    check_eq("no output after an input fault", 0x5A, lgz_model_mem_read8(6, j.out_addr));

    j.in_addr = 0x100000;
    j.out_addr = 0x9FF000 + 3000;
    lgz_model_deny_page(6, 0xA00);
    job_load(&j);
    check_eq("encode output fault status", 2, lgz_model_run(6, 1));
    check_eq("encode output fault word 0", (1u << 31) | (4u << 8) | 2u,
             (uint32_t)lgz_model_rec_word(0));
    check_eq("encode output fault bytes", 4096 - 3000, lgz_model_rec_word(1));
    check_eq("encode output fault address", 0xA00000, lgz_model_rec_word(2));
    check_eq("encode output fault high address", 0, lgz_model_rec_word(3));
  }
}

/* Rate dematching: placement, repeats, saturation, filler and HARQ image */
static void test_rate_dematching(void) {
  struct job j = job_default(40);
  printf("rate dematching: placement, repeats and HARQ image\n");
  lgz_model_reset();

  /* K=40: w_1 is d0[12], w_64 is a dummy of d1, w_65 a dummy of d2 */
  j.ncb = 2;
  j.e = 3;
  lgz_model_mem_write8(1, j.in_addr, 50);
  lgz_model_mem_write8(1, j.in_addr + 1, 100);
  lgz_model_mem_write8(1, j.in_addr + 2, 0x80);
  job_load(&j);
  check_eq("single position status", 0, lgz_model_run(1, 0));
  check_eq("50 + 100 - 127 saturates after each add", 0, lgz_model_llr(0, 12));
  check_eq("untouched position", 0, lgz_model_llr(0, 13));

  /* Every position twice: 100 + 100 saturates to 127 */
  j = job_default(40);
  j.e = 2 * 132;
  for (int i = 0; i < j.e; i++) lgz_model_mem_write8(1, j.in_addr + i, i < 132 ? 100 : -30);
  job_load(&j);
  check_eq("repeat status", 0, lgz_model_run(1, 0));
  int wrong = 0;
  for (int s = 0; s < 3; s++)
    for (int pos = 0; pos < 44; pos++) wrong += lgz_model_llr(s, pos) != 70;
  check_eq("every position 100 - 30", 0, wrong);

  /* Filler forcing and the HARQ image layout */
  j = job_default(40);
  j.f = 5;
  j.e = 3 * 44 - 10;
  j.harq_out = 1;
  for (int i = 0; i < j.e; i++) lgz_model_mem_write8(1, j.in_addr + i, (i % 200) - 100);
  job_load(&j);
  check_eq("filler status", 0, lgz_model_run(1, 0));
  for (int pos = 0; pos < 5; pos++) {
    check_eq("d0 filler", 127, lgz_model_llr(0, pos));
    check_eq("d1 filler", 0, lgz_model_llr(1, pos));
  }
  wrong = 0;
  for (int s = 0; s < 3; s++) {
    for (int pos = 0; pos < 40; pos++) {
      int offset = s * 40 + (pos % 10) * 4 + pos / 10;
      wrong += (signed char)lgz_model_mem_read8(1, j.harq_addr + offset) != lgz_model_llr(s, pos);
    }
    for (int t = 0; t < 4; t++)
      wrong += (signed char)lgz_model_mem_read8(1, j.harq_addr + 120 + 4 * s + t) !=
               lgz_model_llr(s, 40 + t);
  }
  check_eq("HARQ image layout", 0, wrong);

  /* Combine with the stored image, which may hold -128 */
  j = job_default(40);
  j.harq_in = 1;
  j.e = 132;
  for (int i = 0; i < 132; i++) lgz_model_mem_write8(1, j.in_addr + i, 120);
  for (int i = 0; i < 132; i++) lgz_model_mem_write8(1, j.harq_addr + i, i == 0 ? 0x80 : 120);
  job_load(&j);
  check_eq("combine status", 0, lgz_model_run(1, 0));
  check_eq("combine saturates", 127, lgz_model_llr(1, 20));
  check_eq("HARQ -128 plus 120", -8, lgz_model_llr(0, 0));
}

/* Extrinsic exchange timing with overlap off and on */
static void test_schedule(void) {
  static unsigned char bits[6144], d0[6148], d1[6148], d2[6148];
  printf("schedule: a-priori reads with overlap off and on\n");
  for (int overlap = 0; overlap < 2; overlap++) {
    int k = 6144;
    for (int i = 0; i < k; i++) bits[i] = rng() & 1;
    lgz_model_encode(k, bits, d0, d1, d2);
    lgz_model_decode_setup(k, 0, 263, 480, 6, 32, overlap, 0, 0);
    for (int i = 0; i < k + 4; i++) {
      lgz_model_set_llr(0, i, (d0[i] ? -6 : 6) + (int)(rng() % 25) - 12);
      lgz_model_set_llr(1, i, (d1[i] ? -6 : 6) + (int)(rng() % 25) - 12);
      lgz_model_set_llr(2, i, (d2[i] ? -6 : 6) + (int)(rng() % 25) - 12);
    }
    check_eq("half-iterations", 6, lgz_model_decode_run());
    int fresh = 0;
    int older = 0;
    int zero_h0 = 0;
    for (int h = 1; h < 6; h++) {
      for (int pos = 0; pos < k; pos++) {
        int apr = lgz_model_apr(h, pos);
        if (apr == lgz_model_ext(h - 1, pos)) fresh++;
        else if (h >= 3 && apr == lgz_model_ext(h - 3, pos)) older++;
        else if (h < 3 && apr == 0) older++;
      }
    }
    for (int pos = 0; pos < k; pos++) zero_h0 += lgz_model_apr(0, pos) == 0;
    check_eq("half-iteration 0 reads nothing", k, zero_h0);
    if (!overlap) {
      check_eq("overlap off reads h-1", 5 * k, fresh);
      check_eq("overlap off cycles", 8 + 6 * (96 * 2 + 36), lgz_model_cycles());
    } else {
      check(fresh > 0 && older > 0, "overlap reads some older values", 1, older);
      check_eq("overlap reads h-1 or older", 5 * k, fresh + older);
      check_eq("overlap on cycles", 6 * (192 + 8) + 36, lgz_model_cycles());
    }
  }

}

/* Rebuild every a-priori read from the cycle stamps of the schedule */
static void test_stamps(void) {
  static const int cases[][3] = {{40, 16, 1},   {40, 64, 0},   {1056, 16, 1},
                                 {1056, 48, 0}, {6144, 32, 1}, {6144, 64, 1},
                                 {1008, 18, 1}, {1008, 22, 0}};
  static int inverse[6144];
  static int stamp[16][6144];
  printf("stamps: a-priori source of every read\n");
  for (unsigned n = 0; n < sizeof cases / sizeof cases[0]; n++) {
    int k = cases[n][0];
    int window = cases[n][1];
    int overlap = cases[n][2];
    int lanes = k % 32 == 0 ? 16 : (k % 16 == 0 ? 8 : 4);
    int sub = k / lanes;
    int length = window / 2 + 8 + 12;
    int half = window / 4 < sub / 2 ? window / 4 : sub / 2;
    int hi = 9;
    long long f1 = lgz_model_qpp_f1(k);
    long long f2 = lgz_model_qpp_f2(k);

    /* Decode noisy LLRs */
    lgz_model_decode_setup(k, 0, (int)f1, (int)f2, hi, window, overlap, 0, 0);
    for (int s = 0; s < 3; s++)
      for (int i = 0; i < k + 4; i++) lgz_model_set_llr(s, i, (int)(rng() % 61) - 30);
    check_eq("stamps half-iterations", hi, lgz_model_decode_run());

    /* Write stamps of every half-iteration at each natural position */
    for (long long x = 0; x < k; x++) inverse[(f1 * x + f2 * x % k * x) % k] = (int)x;
    for (int h = 0; h < hi; h++) {
      int start = half + h * (overlap ? sub / 2 + half : sub / 2 + length);
      for (int pos = 0; pos < k; pos++) {
        int step = (h & 1) ? inverse[pos] % sub : pos % sub;
        int w = step / window;
        int begin = w * window;
        int end = begin + window < sub ? begin + window : sub;
        int j = step / 2 - begin / 2;
        stamp[h][pos] = start + (w + 1) * (window / 2) + 8 + ((end - begin) / 2 - 1 - j) + 12;
      }
    }

    /* Expect the newest earlier write of the read copy, else 0 */
    int wrong = 0;
    int older = 0;
    for (int h = 1; h < hi; h++) {
      int start = half + h * (overlap ? sub / 2 + half : sub / 2 + length);
      for (int pos = 0; pos < k; pos++) {
        int step = (h & 1) ? inverse[pos] % sub : pos % sub;
        int read = start + step / 2;
        int expected = 0;
        for (int g = h - 1; g >= 0; g -= 2) {
          if (stamp[g][pos] < read) {
            expected = lgz_model_ext(g, pos);
            older += g != h - 1;
            break;
          }
        }
        if (lgz_model_apr(h, pos) != expected) wrong++;
      }
    }
    char what[80];
    snprintf(what, sizeof what, "K=%d W=%d overlap %d a-priori mismatches", k, window, overlap);
    check_eq(what, 0, wrong);
    if (!overlap) check_eq("overlap off reads only h-1", 0, older);
  }
}

/* Saturated inputs keep every compared metric difference below the bound */
static void test_saturation(void) {
  printf("saturation: full-scale LLRs of random sign\n");
  for (int trial = 0; trial < 4; trial++) {
    int k = trial < 2 ? 6144 : 40;
    lgz_model_decode_setup(k, 0, lgz_model_qpp_f1(k), lgz_model_qpp_f2(k), 16, 16 + 48 * (trial & 1),
                           trial & 1, 0, 0);
    for (int s = 0; s < 3; s++)
      for (int i = 0; i < k + 4; i++) lgz_model_set_llr(s, i, (rng() & 1) ? 127 : -128);
    check_eq("saturated run completes", 16, lgz_model_decode_run());
    int outside = 0;
    for (int h = 0; h < 16; h++) {
      for (int pos = 0; pos < k; pos++) {
        outside += abs(lgz_model_ext(h, pos)) > 255 || abs(lgz_model_app(h, pos)) > 127;
        outside += abs(lgz_model_apr(h, pos)) > 255;
      }
    }
    check_eq("values outside their widths", 0, outside);
  }
}

/* A job's result never depends on the previous job */
static void test_isolation(void) {
  static unsigned char first[800];
  static unsigned char second[800];
  printf("isolation: same job after different predecessors\n");
  for (int overlap = 0; overlap < 2; overlap++) {
    for (int round = 0; round < 2; round++) {
      lgz_model_reset();
      struct job big = job_default(6144);
      big.overlap = overlap;
      big.half_iters = 4;
      for (int i = 0; i < big.e; i++)
        lgz_model_mem_write8(2, big.in_addr + i, round ? (int)(rng() & 0xFF) : 60);
      job_load(&big);
      lgz_model_run(2, 0);
      struct job small = job_default(40);
      small.overlap = overlap;
      small.out_llr = 1;
      small.in_addr = 0x900000;
      small.out_addr = 0x910000;
      for (int i = 0; i < small.e; i++)
        lgz_model_mem_write8(5, small.in_addr + i, (i * 37) % 256);
      job_load(&small);
      check_eq("small job status", 0, lgz_model_run(5, 1));
      lgz_model_mem_read_block(5, small.out_addr, round ? second : first, 40);
    }
    check_eq("same output after either predecessor", 0, memcmp(first, second, 40));
  }
}

/* Stop rule, record fields, cost and faults */
static void test_record(void) {
  static unsigned char zeros[20000];
  printf("record: stop rule, fields, cost and faults\n");
  lgz_model_reset();

  /* An all-zero block passes CRC24B at once */
  struct job j = job_default(6144);
  j.stop = 1;
  j.cb_crc24b = 1;
  j.tb = 1;
  j.tb_first = 1;
  j.tb_last = 1;
  j.half_iters = 11;
  memset(zeros, 100, sizeof zeros);
  lgz_model_mem_write_block(9, j.in_addr, zeros, j.e);
  job_load(&j);
  check_eq("cost overlap off", 8 + 11 * (192 + 36) + 24, lgz_model_cost());
  check_eq("zero block status", 0, lgz_model_run(9, 5));
  check_eq("word 0", (1u << 31) | (1u << 24) | (1u << 16) | (1u << 17), (uint32_t)lgz_model_rec_word(0));
  check_eq("bytes", 768, lgz_model_rec_word(1));
  check_eq("cycles", 8 + 192 + 36, lgz_model_rec_word(4));
  check_eq("tag", (int)j.tag, lgz_model_rec_word(5));
  check_eq("pasid and wq", 9 | (5 << 24), lgz_model_rec_word(6));
  check_eq("record byte 3", 0x81, lgz_model_mem_read8(9, j.rec_addr + 3));
  check_eq("record tag byte 1", 0x18, lgz_model_mem_read8(9, j.rec_addr + 21));
  check_eq("record tag byte 2", 0xDE, lgz_model_mem_read8(9, j.rec_addr + 22));
  check_eq("record wq byte", 5, lgz_model_mem_read8(9, j.rec_addr + 27));

  /* Cost with overlap and for the encoder */
  j.overlap = 1;
  job_load(&j);
  check_eq("cost overlap on", 11 * (192 + 8) + 36 + 24, lgz_model_cost());
  j.opcode = 2;
  j.e = 100;
  job_load(&j);
  check_eq("cost encoder", 769 + 2 + 24, lgz_model_cost());

  /* Encoder cycle function: the worked jobs of the cost functions */
  check_eq("encode cycles K=6144", 1058, lgz_model_enc_cycles(6144, 0, 18444, 18528));
  check_eq("encode cycles K=40 E=100", 72, lgz_model_enc_cycles(40, 0, 100, 192));
  check_eq("encode cycles K=40 Ncb=17", 2598, lgz_model_enc_cycles(40, 0, 5000, 17));
  check_eq("encode cycles K=40 E=5000", 152, lgz_model_enc_cycles(40, 0, 5000, 192));
  check_eq("encode cycles K=2008", 2458, lgz_model_enc_cycles(2008, 0, 131071, 6048));

  /* Every term by hand: K=1024 has R = 33, ND = 28, and with F = 8 and
     Ncb = 200 <= K_Pi, U = 36, n = 164 */
  check_eq("encode cycles small, no copy", 129 + 3 + 64, lgz_model_enc_cycles(1024, 8, 150, 200));
  check_eq("encode cycles copy n=164", 129 + 3 + 3 + 64, lgz_model_enc_cycles(1024, 8, 165, 200));
  check_eq("encode cycles copy n=10", 129 + (3 << 2) + 0 + 64, lgz_model_enc_cycles(1024, 8, 165, 46));
  check_eq("encode cycles K=2048 not small", 257 + 3, lgz_model_enc_cycles(2048, 0, 165, 46));
  check_eq("encode cycles K=2016 not small", 253 + 1, lgz_model_enc_cycles(2016, 0, 64, 100));
  check_eq("encode cycles K=2008 Ncb=K_Pi", 252 + 2 + 64, lgz_model_enc_cycles(2008, 3, 100, 2016));
  check_eq("encode cycles K=61 mod 32 = 29", 9 + (1 << 4) + 0 + 64, lgz_model_enc_cycles(61, 0, 64, 33));

  /* The scheduler's cost saturates at 16 bits */
  j = job_default(40);
  j.opcode = 2;
  j.ncb = 1;
  j.e = 131071;
  job_load(&j);
  check_eq("cost encoder saturates", 65535, lgz_model_cost());
  j.e = 100;
  j.ncb = 192;
  job_load(&j);
  check_eq("cost encoder K=40", 72 + 24, lgz_model_cost());

  /* Flip all systematic signs: CRC never passes, so stop_fail */
  j = job_default(1024);
  j.stop = 1;
  j.half_iters = 4;
  for (int i = 0; i < j.e; i++) lgz_model_mem_write8(9, j.in_addr + i, (i * 97 + 13) & 0xFF);
  job_load(&j);
  check_eq("noise block status", 0, lgz_model_run(9, 0));
  check_eq("stop_fail and count", (1u << 31) | (4u << 24) | (1u << 18), (uint32_t)lgz_model_rec_word(0) & 0xFF0F00FFu);

  /* Fault on the second input page */
  j = job_default(6144);
  j.in_addr = 0x7FF000 + 100;
  lgz_model_deny_page(9, 0x800);
  job_load(&j);
  check_eq("input fault status", 2, lgz_model_run(9, 0));
  check_eq("input fault word 0", (1u << 31) | (1u << 8) | 2u, (uint32_t)lgz_model_rec_word(0));
  check_eq("input fault bytes", 4096 - 100, lgz_model_rec_word(1));
  check_eq("input fault address", 0x800000, lgz_model_rec_word(2));

  /* Fault on the first output page: address is the stream start */
  j = job_default(40);
  j.out_addr = 0xA00010;
  lgz_model_deny_page(9, 0xA00);
  job_load(&j);
  check_eq("output fault status", 2, lgz_model_run(9, 0));
  check_eq("output fault field", 4, (lgz_model_rec_word(0) >> 8) & 0xFF);
  check_eq("output fault bytes", 0, lgz_model_rec_word(1));
  check_eq("output fault address", 0xA00010, lgz_model_rec_word(2));

  /* HARQ read comes before HARQ write */
  j = job_default(40);
  j.harq_in = 1;
  j.harq_out = 1;
  j.harq_addr = 0xB00000 - 20;
  lgz_model_deny_page(9, 0xB00);
  job_load(&j);
  check_eq("HARQ fault status", 2, lgz_model_run(9, 0));
  check_eq("HARQ fault field", 2, (lgz_model_rec_word(0) >> 8) & 0xFF);
  check_eq("HARQ fault bytes", 20, lgz_model_rec_word(1));
  j.harq_in = 0;
  job_load(&j);
  check_eq("HARQ write fault status", 2, lgz_model_run(9, 0));
  check_eq("HARQ write fault field", 3, (lgz_model_rec_word(0) >> 8) & 0xFF);

  /* Descriptor error record */
  j = job_default(40);
  j.window = 3;
  job_load(&j);
  check_eq("desc error status", 1, lgz_model_run(9, 7));
  check_eq("desc error word 0", (1u << 31) | (9u << 8) | 1u, (uint32_t)lgz_model_rec_word(0));
  check_eq("desc error bytes", 0, lgz_model_rec_word(1));
}

/* Validation code 14 and the pr field of FAULT records */
static void test_page_requests(void) {
  static unsigned char llr[20000];
  printf("page requests: validation code 14 and the record's pr field\n");
  lgz_model_reset();
  for (int i = 0; i < (int)sizeof llr; i++) llr[i] = (unsigned char)(100 + i % 7);

  /* block_on_fault needs pr_enable of the job's work queue, checked last */
  struct job j = job_default(40);
  j.block_on_fault = 1;
  job_load(&j);
  check_eq("block_on_fault without pr_enable", (1 << 8) | 14, lgz_model_validate_on(7, 2));
  lgz_model_set_pr_enable(2, 1);
  check_eq("block_on_fault with pr_enable", 0, lgz_model_validate_on(7, 2));
  check_eq("other work queue", (1 << 8) | 14, lgz_model_validate_on(7, 3));
  j.f1 = 40;
  job_load(&j);
  check_eq("code 13 before 14", (1 << 8) | 13, lgz_model_validate_on(7, 3));
  j = job_default(40);
  j.block_on_fault = 1;
  j.opcode = 2;
  job_load(&j);
  check_eq("encode job, code 14", (1 << 8) | 14, lgz_model_validate_on(7, 3));
  check_eq("encode job with pr_enable", 0, lgz_model_validate_on(7, 2));
  j.opcode = 1;
  job_load(&j);
  check_eq("DESC_ERROR run", 1, lgz_model_run(7, 3));
  check_eq("DESC_ERROR word 0", (1u << 31) | (14u << 8) | 1u, (uint32_t)lgz_model_rec_word(0));
  check_eq("no page request for a refused job", 0, lgz_model_pr_requests());

  /* Absent pages made present on request: the same record as without faults */
  j = job_default(6144);
  j.harq_in = 1;
  j.harq_out = 1;
  j.in_addr = 0x1000000 + 300;
  j.harq_addr = 0x2000000 + 40;
  j.out_addr = 0x3000000 + 4000;
  lgz_model_mem_write_block(7, j.in_addr, llr, j.e);
  job_load(&j);
  check_eq("reference run", 0, lgz_model_run(7, 2));
  uint32_t reference[8];
  for (int i = 0; i < 8; i++) reference[i] = (uint32_t)lgz_model_rec_word(i);
  lgz_model_mem_write_block(7, j.harq_addr, llr, 3 * 6144 + 12);
  lgz_model_mem_write_block(8, j.in_addr, llr, j.e);
  lgz_model_mem_write_block(8, j.harq_addr, llr, 3 * 6144 + 12);
  lgz_model_mem_write_block(7, j.harq_addr, (unsigned char[3 * 6144 + 12]){0}, 3 * 6144 + 12);
  j.block_on_fault = 1;
  for (long long vpn = 0x1000; vpn <= 0x1004; vpn++) lgz_model_page_access(8, vpn, 0, 0);
  for (long long vpn = 0x2000; vpn <= 0x2004; vpn++) {
    lgz_model_page_access(8, vpn, 0, 0);
    lgz_model_page_response(8, vpn, 0, 0);
  }
  lgz_model_page_access(8, 0x3000, 0, 0);
  lgz_model_page_access(8, 0x3001, 1, 0);
  lgz_model_page_response(8, 0x3001, 0, 0);
  lgz_model_mem_write_block(8, j.harq_addr, (unsigned char[3 * 6144 + 12]){0}, 3 * 6144 + 12);
  job_load(&j);
  check_eq("absent pages run", 0, lgz_model_run(8, 2));
  check_eq("page requests: 5 input, 5 HARQ read, 5 HARQ write, 2 output", 17,
           lgz_model_pr_requests());
  check_eq("none failed", 0, lgz_model_pr_failed());
  for (int i = 0; i < 5; i++) {
    char what[48];
    snprintf(what, sizeof what, "absent pages record word %d", i);
    check_eq(what, (long long)reference[i], (uint32_t)lgz_model_rec_word(i));
  }
  check_eq("HARQ page made writable", 3, lgz_model_page_state(8, 0x2002));
  check_eq("output page made writable", 3, lgz_model_page_state(8, 0x3001));
  job_load(&j);
  check_eq("second run", 0, lgz_model_run(8, 2));
  check_eq("no request once present", 0, lgz_model_pr_requests());

  /* Each outcome on each stream */
  static const struct {
    int stream, code, grant, pr;
  } outcomes[] = {{1, 1, 0, 1}, {2, 2, 0, 2}, {3, 3, 0, 2}, {4, 0, 3, 3},
                  {1, 0, 3, 3}, {2, 1, 0, 1}, {3, 0, 2, 3}, {4, 2, 0, 2}};
  for (int n = 0; n < (int)(sizeof outcomes / sizeof outcomes[0]); n++) {
    int pasid = 20 + n;
    long long base[5] = {0, 0x1000000, 0x2000000, 0x2000000, 0x3000000};
    long long start[5] = {0, j.in_addr, j.harq_addr, j.harq_addr, j.out_addr};
    long long vpn = (base[outcomes[n].stream] >> 12) + 1;
    char what[64];
    lgz_model_mem_write_block(pasid, j.in_addr, llr, j.e);
    if (outcomes[n].stream == 3) lgz_model_page_access(pasid, vpn, 1, 0);
    else lgz_model_page_access(pasid, vpn, 0, 0);
    lgz_model_page_response(pasid, vpn, outcomes[n].code, outcomes[n].grant);
    job_load(&j);
    snprintf(what, sizeof what, "stream %d code %d grant %d status", outcomes[n].stream,
             outcomes[n].code, outcomes[n].grant);
    check_eq(what, 2, lgz_model_run(pasid, 2));
    snprintf(what, sizeof what, "stream %d code %d word 0", outcomes[n].stream, outcomes[n].code);
    check_eq(what,
             (1u << 31) | ((uint32_t)outcomes[n].pr << 20) | ((uint32_t)outcomes[n].stream << 8) | 2u,
             (uint32_t)lgz_model_rec_word(0));
    snprintf(what, sizeof what, "stream %d code %d bytes", outcomes[n].stream, outcomes[n].code);
    check_eq(what, ((vpn << 12) - start[outcomes[n].stream]), lgz_model_rec_word(1));
    snprintf(what, sizeof what, "stream %d code %d address", outcomes[n].stream, outcomes[n].code);
    check_eq(what, (uint32_t)(vpn << 12), (uint32_t)lgz_model_rec_word(2));
    snprintf(what, sizeof what, "stream %d code %d requests", outcomes[n].stream, outcomes[n].code);
    check_eq(what, 1, lgz_model_pr_requests());
    check_eq("failed requests", outcomes[n].code != 0, lgz_model_pr_failed());
  }

  /* Without block_on_fault a read-only page ends the job with pr 0 */
  j.block_on_fault = 0;
  lgz_model_page_access(40, 0x3000, 1, 0);
  lgz_model_mem_write_block(40, j.in_addr, llr, j.e);
  job_load(&j);
  check_eq("read-only output, no request", 2, lgz_model_run(40, 0));
  check_eq("read-only output word 0", (1u << 31) | (4u << 8) | 2u, (uint32_t)lgz_model_rec_word(0));
  check_eq("no page request", 0, lgz_model_pr_requests());

  /* A record never sends a page request */
  j = job_default(40);
  j.block_on_fault = 1;
  j.rec_addr = 0x5000020;
  lgz_model_page_access(41, 0x5000, 1, 0);
  lgz_model_mem_write8(41, j.rec_addr, 0x77);
  job_load(&j);
  check_eq("record on a read-only page", 0, lgz_model_run(41, 2));
  check_eq("record page untouched", 0x77, lgz_model_mem_read8(41, j.rec_addr));
  check_eq("record page stays read-only", 1, lgz_model_page_state(41, 0x5000));

  /* Encoder streams */
  j = job_default(6144);
  j.opcode = 2;
  j.block_on_fault = 1;
  j.e = 18444;
  j.in_addr = 0x6000000 + 500;
  j.out_addr = 0x7000000 + 3000;
  lgz_model_page_access(42, 0x6000, 0, 0);
  lgz_model_page_response(42, 0x6000, 2, 0);
  job_load(&j);
  check_eq("encode input FAILURE", 2, lgz_model_run(42, 2));
  check_eq("encode input word 0", (1u << 31) | (2u << 20) | (1u << 8) | 2u,
           (uint32_t)lgz_model_rec_word(0));
  check_eq("encode input address", 0x6000000 + 500, lgz_model_rec_word(2));
  lgz_model_page_access(43, 0x7000, 0, 0);
  lgz_model_page_access(43, 0x7001, 1, 0);
  lgz_model_page_response(43, 0x7001, 1, 0);
  job_load(&j);
  check_eq("encode output INVALID", 2, lgz_model_run(43, 2));
  check_eq("encode output word 0", (1u << 31) | (1u << 20) | (4u << 8) | 2u,
           (uint32_t)lgz_model_rec_word(0));
  check_eq("encode output bytes", 4096 - 3000, lgz_model_rec_word(1));
  check_eq("encode output requests", 2, lgz_model_pr_requests());
}

/* Bank conflict with a bad coefficient still ends */
static void test_conflict(void) {
  printf("conflict: bad f1, f2 set the flag\n");
  lgz_model_decode_setup(6144, 0, 262, 480, 4, 32, 1, 0, 0);
  check_eq("bad QPP runs", 4, lgz_model_decode_run());
  check_eq("conflict flag", 1, lgz_model_conflict());
  lgz_model_decode_setup(6144, 0, 263, 480, 4, 32, 1, 0, 0);
  lgz_model_decode_run();
  check_eq("no conflict", 0, lgz_model_conflict());
}

int main(void) {
  test_crc();
  test_qpp();
  test_validation();
  test_contexts();
  test_encode_validation();
  test_encode_job();
  test_rate_dematching();
  test_round_trip();
  test_context_events();
  test_registers();
  test_schedule();
  test_stamps();
  test_saturation();
  test_isolation();
  test_record();
  test_conflict();
  test_page_requests();
  printf("%d checks, %d failed\n", checks, failures);
  if (failures) {
    printf("TEST FAILED\n");
    return 1;
  }
  printf("TEST PASSED\n");
  return 0;
}
