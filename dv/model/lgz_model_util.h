/* Reference model helpers */
#ifndef LGZ_MODEL_UTIL_H
#define LGZ_MODEL_UTIL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Code tables: -1 for a size outside the 188 LTE sizes */
int lgz_model_k_size(int index);
int lgz_model_qpp_f1(int k);
int lgz_model_qpp_f2(int k);

/* CRC parity of a bit sequence, one bit per byte, first bit highest:
   which 0 for CRC24A, 1 for CRC24B */
int lgz_model_crc24(int which, const unsigned char *bits, int count);

/* Validation as the given PASID, without touching the TB contexts */
int lgz_model_validate_for(int pasid);

/* TB CRC24A verdict after a half-iteration of the last run */
int lgz_model_tb_pass(int half_iter);

/* Block transfers for the accuracy study */
void lgz_model_mem_write_block(int pasid, long long addr,
                               const unsigned char *data, int count);
void lgz_model_mem_read_block(int pasid, long long addr, unsigned char *data,
                              int count);
void lgz_model_set_llr_block(int stream, const signed char *values,
                             int count);
void lgz_model_hard_block(int half_iter, unsigned char *bits);

/* Encoder alone: K code-block bits in, d0, d1, d2 of K+4 bits out */
int lgz_model_encode(int k, const unsigned char *bits, unsigned char *d0,
                     unsigned char *d1, unsigned char *d2);

#ifdef __cplusplus
}
#endif

#endif
