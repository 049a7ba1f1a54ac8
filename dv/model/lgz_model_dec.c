/* Turbo decoder model */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lgz_model_int.h"

#define HISTORY_MAX 8
#define WINDOWS_MAX (LGZ_SUB_MAX / 16 + 1)

int8_t lgz_dec_llr[3][LGZ_POS_MAX];

struct metric_store {
  int alpha_border[LGZ_LANES_MAX][LGZ_STATES];
  int beta_border[LGZ_LANES_MAX][LGZ_STATES];
  int acquisition[LGZ_LANES_MAX][WINDOWS_MAX][LGZ_STATES];
};

static struct lgz_dec_cfg cfg;
static int lanes;
static int sub_len;
static int border_len;
static int half_iters_done;
static int conflict;
static int cycles;
static int perm[LGZ_K_MAX];

static int16_t result_apr[LGZ_HI_MAX][LGZ_K_MAX];
static int16_t result_ext[LGZ_HI_MAX][LGZ_K_MAX];
static int8_t result_app[LGZ_HI_MAX][LGZ_K_MAX];
static uint8_t result_hard[LGZ_HI_MAX][LGZ_K_MAX];
static uint8_t result_cb_pass[LGZ_HI_MAX];
static uint8_t result_tb_pass[LGZ_HI_MAX];
static uint32_t result_tb_crc[LGZ_HI_MAX];

static int history_time[2][LGZ_K_MAX][HISTORY_MAX];
static int16_t history_value[2][LGZ_K_MAX][HISTORY_MAX];
static uint8_t history_count[2][LGZ_K_MAX];

static struct metric_store stored[2];
static struct metric_store fresh;

static int next_state[LGZ_STATES][2];
static int parity_bit[LGZ_STATES][2];
static int trellis_ready;

static void trellis_init(void) {
  for (int s = 0; s < LGZ_STATES; s++) {
    int r0 = (s >> 2) & 1;
    int r1 = (s >> 1) & 1;
    int r2 = s & 1;
    for (int u = 0; u < 2; u++) {
      int a = u ^ r1 ^ r2;
      parity_bit[s][u] = a ^ r0 ^ r2;
      next_state[s][u] = 4 * a + 2 * r0 + r1;
    }
  }
  trellis_ready = 1;
}

static void metric_fail(const char *where, int spread, int lane, int node) {
  fprintf(stderr,
          "lgz_model: %s metric difference %d reaches %d (K=%d lane %d "
          "node %d)\n",
          where, spread, LGZ_METRIC_LIMIT, cfg.k, lane, node);
  abort();
}

/* Branch metrics of one step, indexed [u][p] */
static void branch(int x, int y, int gamma[2][2]) {
  gamma[0][0] = lgz_asr(x + y, 1);
  gamma[0][1] = lgz_asr(x, 1);
  gamma[1][0] = lgz_asr(y, 1);
  gamma[1][1] = 0;
}

static void alpha_step(const int *in, int gamma[2][2], int *out) {
  for (int s = 0; s < LGZ_STATES; s++) out[s] = -0x40000000;
  for (int s = 0; s < LGZ_STATES; s++) {
    for (int u = 0; u < 2; u++) {
      int value = in[s] + gamma[u][parity_bit[s][u]];
      int target = next_state[s][u];
      if (value > out[target]) out[target] = value;
    }
  }
}

static void beta_step(const int *in, int gamma[2][2], int *out) {
  for (int s = 0; s < LGZ_STATES; s++) {
    int best = -0x40000000;
    for (int u = 0; u < 2; u++) {
      int value = gamma[u][parity_bit[s][u]] + in[next_state[s][u]];
      if (value > best) best = value;
    }
    out[s] = best;
  }
}

/* Check the spread of the four radix-4 candidates of every state */
static void check_alpha_pair(const int *in, int g0[2][2], int g1[2][2],
                             int lane, int node) {
  int high[LGZ_STATES];
  int low[LGZ_STATES];
  for (int s = 0; s < LGZ_STATES; s++) {
    high[s] = -0x40000000;
    low[s] = 0x40000000;
  }
  for (int s = 0; s < LGZ_STATES; s++) {
    for (int u0 = 0; u0 < 2; u0++) {
      int mid = next_state[s][u0];
      int partial = in[s] + g0[u0][parity_bit[s][u0]];
      for (int u1 = 0; u1 < 2; u1++) {
        int value = partial + g1[u1][parity_bit[mid][u1]];
        int target = next_state[mid][u1];
        if (value > high[target]) high[target] = value;
        if (value < low[target]) low[target] = value;
      }
    }
  }
  for (int s = 0; s < LGZ_STATES; s++)
    if (high[s] - low[s] >= LGZ_METRIC_LIMIT)
      metric_fail("alpha", high[s] - low[s], lane, node);
}

static void check_beta_pair(const int *in, int g0[2][2], int g1[2][2],
                            int lane, int node, const char *where) {
  for (int s = 0; s < LGZ_STATES; s++) {
    int high = -0x40000000;
    int low = 0x40000000;
    for (int u0 = 0; u0 < 2; u0++) {
      int mid = next_state[s][u0];
      for (int u1 = 0; u1 < 2; u1++) {
        int value = g0[u0][parity_bit[s][u0]] + g1[u1][parity_bit[mid][u1]] +
                    in[next_state[mid][u1]];
        if (value > high) high = value;
        if (value < low) low = value;
      }
    }
    if (high - low >= LGZ_METRIC_LIMIT) metric_fail(where, high - low, lane, node);
  }
}

static void vector_equal(int *v) {
  for (int s = 0; s < LGZ_STATES; s++) v[s] = 0;
}

static void vector_known(int *v) {
  v[0] = 0;
  for (int s = 1; s < LGZ_STATES; s++) v[s] = -LGZ_INIT_PENALTY;
}

/* Beta at node K of the terminating trellis of one code */
static void tail_vector(int code, int *out) {
  int k = cfg.k;
  static const int sys_stream[3] = {0, 2, 1};
  static const int sys_offset[3] = {0, 0, 1};
  static const int par_stream[3] = {1, 0, 2};
  static const int par_offset[3] = {0, 1, 1};
  int beta[LGZ_STATES];
  int next[LGZ_STATES];

  vector_known(beta);
  for (int t = 2; t >= 0; t--) {
    int base = k + 2 * code;
    int x = lgz_sat(lgz_dec_llr[sys_stream[t]][base + sys_offset[t]], 127);
    int y = lgz_dec_llr[par_stream[t]][base + par_offset[t]];
    for (int s = 0; s < LGZ_STATES; s++) {
      int r0 = (s >> 2) & 1;
      int r1 = (s >> 1) & 1;
      int r2 = s & 1;
      int u = r1 ^ r2;
      int p = r0 ^ r2;
      int gamma = lgz_asr((u ? 0 : x) + (p ? 0 : y), 1);
      next[s] = gamma + beta[2 * r0 + r1];
    }
    memcpy(beta, next, sizeof beta);
  }
  memcpy(out, beta, sizeof beta);
}

static int read_extrinsic(int copy, int pos, int time) {
  int best_time = -1;
  int value = 0;
  for (int i = 0; i < history_count[copy][pos]; i++) {
    int stamp = history_time[copy][pos][i];
    if (stamp < time && stamp >= best_time) {
      best_time = stamp;
      value = history_value[copy][pos][i];
    }
  }
  return value;
}

static void write_extrinsic(int copy, int pos, int time, int value) {
  int count = history_count[copy][pos];
  if (count == HISTORY_MAX) {
    memmove(&history_time[copy][pos][0], &history_time[copy][pos][1],
            (HISTORY_MAX - 1) * sizeof(int));
    memmove(&history_value[copy][pos][0], &history_value[copy][pos][1],
            (HISTORY_MAX - 1) * sizeof(int16_t));
    count--;
  }
  history_time[copy][pos][count] = time;
  history_value[copy][pos][count] = (int16_t)value;
  history_count[copy][pos] = (uint8_t)(count + 1);
}

/* Steps of the acquisition across a lane border */
int lgz_dec_border_len(int sub_len, int window) {
  int length = window / 4 * 2;
  return length < sub_len ? length : sub_len;
}

static int half_iter_length(void) {
  return cfg.window / 2 + LGZ_ACQ_LEN + LGZ_PIPE;
}

/* Read cycle of pair 0; the border reads take the border_len / 2 cycles
   before it */
static int half_iter_start(int h) {
  if (cfg.overlap) return border_len / 2 + h * (sub_len / 2 + border_len / 2);
  return border_len / 2 + h * (sub_len / 2 + half_iter_length());
}

/* Step inputs of one lane at the given read cycle of pair 0 */
static void gather(int h, int lane, int first_step, int count, int time,
                   int *positions, int *xs, int gammas[][2][2], int record) {
  int code = h & 1;
  int read_copy = (h + 1) & 1;
  for (int n = 0; n < count; n++) {
    int k = lane * sub_len + first_step + n;
    int pos = code ? perm[k] : k;
    int sys = lgz_dec_llr[0][pos];
    int par = code ? lgz_dec_llr[2][k] : lgz_dec_llr[1][k];
    int apr = h == 0 ? 0 : read_extrinsic(read_copy, pos, time + n / 2);
    if (positions) positions[n] = pos;
    xs[n] = lgz_sat(sys + apr, 127);
    if (record) result_apr[h][pos] = (int16_t)apr;
    branch(xs[n], par, gammas[n]);
  }
}

/* One lane of one half-iteration */
static void run_lane(int h, int lane, const int *tail) {
  static int alpha[LGZ_SUB_MAX + 1][LGZ_STATES];
  static int gammas[LGZ_SUB_MAX][2][2];
  static int xs[LGZ_SUB_MAX];
  static int natural[LGZ_SUB_MAX];
  int code = h & 1;
  int first = h < 2;
  int window = cfg.window;
  int windows = (sub_len + window - 1) / window;
  int start = half_iter_start(h);
  int write_copy = h & 1;

  /* Gather the step inputs */
  gather(h, lane, 0, sub_len, start, natural, xs, gammas, 1);

  /* Acquire alpha over the previous lane's last steps */
  if (lane == 0) {
    vector_known(alpha[0]);
  } else {
    int acq[LGZ_STATES];
    int next[LGZ_STATES];
    int acq_xs[LGZ_SUB_MAX];
    int acq_gammas[LGZ_SUB_MAX][2][2];
    gather(h, lane - 1, sub_len - border_len, border_len, start - border_len / 2, 0,
           acq_xs, acq_gammas, 0);
    if (first)
      vector_equal(acq);
    else
      memcpy(acq, stored[code].alpha_border[lane - 1], sizeof acq);
    for (int n = 0; n < border_len; n++) {
      if ((n & 1) == 0)
        check_alpha_pair(acq, acq_gammas[n], acq_gammas[n + 1], lane, n - border_len);
      alpha_step(acq, acq_gammas[n], next);
      memcpy(acq, next, sizeof acq);
    }
    memcpy(alpha[0], acq, sizeof acq);
  }
  for (int r = 0; r < sub_len; r++) {
    if ((r & 1) == 0)
      check_alpha_pair(alpha[r], gammas[r], gammas[r + 1], lane, r);
    alpha_step(alpha[r], gammas[r], alpha[r + 1]);
  }
  memcpy(fresh.alpha_border[lane], alpha[sub_len - border_len], sizeof alpha[0]);

  /* Acquire beta over the next lane's first steps */
  int end_vector[LGZ_STATES];
  if (lane == lanes - 1) {
    memcpy(end_vector, tail, sizeof end_vector);
  } else {
    int next[LGZ_STATES];
    int acq_xs[LGZ_SUB_MAX];
    int acq_gammas[LGZ_SUB_MAX][2][2];
    gather(h, lane + 1, 0, border_len, start, 0, acq_xs, acq_gammas, 0);
    if (first)
      vector_equal(end_vector);
    else
      memcpy(end_vector, stored[code].beta_border[lane + 1], sizeof end_vector);
    for (int n = border_len; n > 0; n--) {
      if ((n & 1) == 0)
        check_beta_pair(end_vector, acq_gammas[n - 2], acq_gammas[n - 1], lane,
                        sub_len + n - 2, "border acquisition");
      beta_step(end_vector, acq_gammas[n - 1], next);
      memcpy(end_vector, next, sizeof end_vector);
    }
  }
  if (border_len == sub_len) memcpy(fresh.beta_border[lane], end_vector, sizeof end_vector);

  /* Run beta backward window by window */
  for (int w = 0; w < windows; w++) {
    int begin = w * window;
    int end = begin + window < sub_len ? begin + window : sub_len;
    int beta[LGZ_STATES];
    int next[LGZ_STATES];

    if (w == windows - 1) {
      memcpy(beta, end_vector, sizeof beta);
      if (w >= 1 && end - begin <= LGZ_ACQ_LEN)
        memcpy(fresh.acquisition[lane][w], end_vector, sizeof beta);
    } else {
      int acq_node = end + LGZ_ACQ_LEN < sub_len ? end + LGZ_ACQ_LEN : sub_len;

      /* The border acquisition runs later, so node B takes the stored end
         vector of the previous half-iteration of the code */
      if (acq_node == sub_len && lane == lanes - 1)
        memcpy(beta, tail, sizeof beta);
      else if (first)
        vector_equal(beta);
      else
        memcpy(beta, stored[code].acquisition[lane][w + 1], sizeof beta);
      for (int node = acq_node; node > end; node--) {
        if (((node - end) & 1) == 0)
          check_beta_pair(beta, gammas[node - 2], gammas[node - 1], lane,
                          node - 2, "acquisition");
        beta_step(beta, gammas[node - 1], next);
        memcpy(beta, next, sizeof beta);
      }
    }

    for (int node = end; node > begin; node--) {
      int r = node - 1;
      int best[2] = {-0x40000000, -0x40000000};
      int pair = r / 2;
      int slot = pair - begin / 2;
      int stamp = start + (w + 1) * (window / 2) + LGZ_ACQ_LEN +
                  ((end - begin) / 2 - 1 - slot) + LGZ_PIPE;

      if (((node - begin) & 1) == 0)
        check_beta_pair(beta, gammas[r - 1], gammas[r], lane, r - 1, "beta");

      /* Form the LLR of step r */
      for (int s = 0; s < LGZ_STATES; s++) {
        for (int u = 0; u < 2; u++) {
          int value = alpha[r][s] + gammas[r][u][parity_bit[s][u]] +
                      beta[next_state[s][u]];
          if (value > best[u]) best[u] = value;
        }
      }
      int llr = best[0] - best[1];
      if (llr >= LGZ_METRIC_LIMIT || llr <= -LGZ_METRIC_LIMIT)
        metric_fail("llr", llr, lane, r);
      int extrinsic = lgz_sat(lgz_asr(11 * (2 * llr - xs[r]), 4), 255);
      int pos = natural[r];
      result_ext[h][pos] = (int16_t)extrinsic;
      result_app[h][pos] = (int8_t)lgz_sat(2 * llr, 127);
      result_hard[h][pos] = llr < 0;
      write_extrinsic(write_copy, pos, stamp, extrinsic);

      beta_step(beta, gammas[r], next);
      memcpy(beta, next, sizeof beta);

      /* Keep vectors for the next half-iteration of this code */
      if (r == border_len) memcpy(fresh.beta_border[lane], beta, sizeof beta);
      if (w >= 1 && r == begin + LGZ_ACQ_LEN && r < sub_len)
        memcpy(fresh.acquisition[lane][w], beta, sizeof beta);
    }
  }
}

static void check_conflict(void) {
  conflict = 0;
  for (int r = 0; r < sub_len && !conflict; r++) {
    uint32_t used = 0;
    for (int lane = 0; lane < lanes; lane++) {
      int bank = perm[lane * sub_len + r] / sub_len;
      if (used & (1u << bank)) conflict = 1;
      used |= 1u << bank;
    }
  }
}

static void check_crc(int h) {
  static uint8_t bits[LGZ_K_MAX];
  int k = cfg.k;
  int f = cfg.f;
  int payload_end = cfg.cb_crc24b ? k - 24 : k;

  for (int pos = 0; pos < k; pos++) bits[pos] = pos < f ? 0 : result_hard[h][pos];
  result_cb_pass[h] = lgz_crc_bits(LGZ_CRC24B, bits, k) == 0;
  int length = payload_end > f ? payload_end - f : 0;
  uint32_t crc = lgz_crc_bits(LGZ_CRC24A, bits + f, length);
  uint32_t total = lgz_crc_shift(LGZ_CRC24A, cfg.tb_ctx, length) ^ crc;
  result_tb_crc[h] = total;
  result_tb_pass[h] = total == 0;
}

int lgz_dec_run(const struct lgz_dec_cfg *setup) {
  int tails[2][LGZ_STATES];

  if (!trellis_ready) trellis_init();
  cfg = *setup;
  lanes = lgz_lanes_for(cfg.k);
  sub_len = cfg.k / lanes;
  border_len = lgz_dec_border_len(sub_len, cfg.window);

  /* Interleave and check banks */
  for (int x = 0; x < cfg.k; x++) {
    long long value = (long long)cfg.f1 * x + (long long)cfg.f2 * x % cfg.k * x;
    perm[x] = (int)(value % cfg.k);
  }
  check_conflict();

  /* Clear the job's state */
  memset(history_count, 0, sizeof history_count);
  memset(result_apr, 0, sizeof result_apr);
  memset(result_ext, 0, sizeof result_ext);
  memset(result_app, 0, sizeof result_app);
  memset(result_hard, 0, sizeof result_hard);
  memset(result_cb_pass, 0, sizeof result_cb_pass);
  memset(result_tb_pass, 0, sizeof result_tb_pass);
  memset(result_tb_crc, 0, sizeof result_tb_crc);
  memset(stored, 0, sizeof stored);
  tail_vector(0, tails[0]);
  tail_vector(1, tails[1]);

  /* Run half-iterations until the stop rule holds */
  half_iters_done = cfg.half_iters;
  for (int h = 0; h < cfg.half_iters; h++) {
    int code = h & 1;
    memset(&fresh, 0, sizeof fresh);
    for (int lane = 0; lane < lanes; lane++) {
      run_lane(h, lane, tails[code]);
    }
    stored[code] = fresh;
    check_crc(h);
    if ((cfg.stop == 1 && result_cb_pass[h]) ||
        (cfg.stop == 2 && result_tb_pass[h])) {
      half_iters_done = h + 1;
      break;
    }
  }

  if (cfg.overlap)
    cycles = half_iters_done * (sub_len / 2 + border_len / 2) + half_iter_length();
  else
    cycles = border_len / 2 + half_iters_done * (sub_len / 2 + half_iter_length());
  return half_iters_done;
}

int lgz_dec_lanes(void) { return lanes; }
int lgz_dec_sub_len(void) { return sub_len; }
int lgz_dec_done(void) { return half_iters_done; }
int lgz_dec_conflict(void) { return conflict; }
int lgz_dec_cycles(void) { return cycles; }

static int in_range(int h, int pos) {
  return h >= 0 && h < LGZ_HI_MAX && pos >= 0 && pos < LGZ_K_MAX;
}

int lgz_dec_cb_pass(int h) { return in_range(h, 0) ? result_cb_pass[h] : 0; }
int lgz_dec_tb_pass(int h) { return in_range(h, 0) ? result_tb_pass[h] : 0; }
uint32_t lgz_dec_tb_crc(int h) { return in_range(h, 0) ? result_tb_crc[h] : 0; }
int lgz_dec_apr(int h, int pos) { return in_range(h, pos) ? result_apr[h][pos] : 0; }
int lgz_dec_ext(int h, int pos) { return in_range(h, pos) ? result_ext[h][pos] : 0; }
int lgz_dec_app(int h, int pos) { return in_range(h, pos) ? result_app[h][pos] : 0; }
int lgz_dec_hard(int h, int pos) { return in_range(h, pos) ? result_hard[h][pos] : 0; }
