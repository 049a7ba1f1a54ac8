/* Reference model internals */
#ifndef LGZ_MODEL_INT_H
#define LGZ_MODEL_INT_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define LGZ_K_MAX 6144
#define LGZ_POS_MAX (LGZ_K_MAX + 4)
#define LGZ_HI_MAX 16
#define LGZ_LANES_MAX 16
#define LGZ_SUB_MAX 384
#define LGZ_STATES 8

#define LGZ_ACQ_LEN 8
#define LGZ_RD_LAT 3
#define LGZ_SISO_OUT_DELAY 6
#define LGZ_WR_LAT 3
#define LGZ_PIPE (LGZ_RD_LAT + LGZ_SISO_OUT_DELAY + LGZ_WR_LAT)
#define LGZ_INIT_PENALTY 256
#define LGZ_JOB_GAP 24
#define LGZ_METRIC_LIMIT 1024

#define LGZ_CRC24A 0x864CFBu
#define LGZ_CRC24B 0x800063u

/* Code tables and helpers */
int lgz_k_index(int k);
int lgz_lanes_for(int k);
int lgz_sat(int value, int limit);
int lgz_asr(int value, int shift);
uint32_t lgz_crc_bits(uint32_t poly, const uint8_t *bits, int count);
uint32_t lgz_crc_shift(uint32_t poly, uint32_t crc, int count);

/* Circular buffer entry: stream in bits [15:13] and position below them */
#define LGZ_CB_NULL 0xFFFFu
int lgz_cb_build(int k, int f, uint16_t *map);

/* Decoder */
struct lgz_dec_cfg {
  int k;
  int f;
  int f1;
  int f2;
  int half_iters;
  int window;
  int overlap;
  int stop;
  int cb_crc24b;
  uint32_t tb_ctx;
};

extern int8_t lgz_dec_llr[3][LGZ_POS_MAX];
int lgz_dec_run(const struct lgz_dec_cfg *cfg);
int lgz_dec_border_len(int sub_len, int window);
int lgz_dec_lanes(void);
int lgz_dec_sub_len(void);
int lgz_dec_done(void);
int lgz_dec_conflict(void);
int lgz_dec_cycles(void);
int lgz_dec_cb_pass(int half_iter);
int lgz_dec_tb_pass(int half_iter);
uint32_t lgz_dec_tb_crc(int half_iter);
int lgz_dec_apr(int half_iter, int pos);
int lgz_dec_ext(int half_iter, int pos);
int lgz_dec_app(int half_iter, int pos);
int lgz_dec_hard(int half_iter, int pos);

/* Encoder: d streams of K+4 bits from K code-block bits */
void lgz_enc_turbo(int k, int f1, int f2, const uint8_t *bits, uint8_t *d0,
                   uint8_t *d1, uint8_t *d2);

#ifdef __cplusplus
}
#endif

#endif
