/* Encoder testbench access to the reference model's encoder and CRC */
#include <string.h>

#include "../../model/lgz_model_util.h"

#define TB_ENC_K_MAX 6144

static unsigned char block[TB_ENC_K_MAX + 4];
static unsigned char streams[3][TB_ENC_K_MAX + 4];

void tb_enc_clear(void) { memset(block, 0, sizeof block); }

void tb_enc_set_bit(int pos, int value) {
  if (pos >= 0 && pos < TB_ENC_K_MAX) block[pos] = (unsigned char)(value & 1);
}

int tb_enc_get_bit(int pos) { return (pos >= 0 && pos < TB_ENC_K_MAX) ? block[pos] : 0; }

/* CRC parity of block[first .. first+count-1], first bit highest */
int tb_enc_crc(int which, int first, int count) {
  if (first < 0 || count < 0 || first + count > TB_ENC_K_MAX) return -1;
  return lgz_model_crc24(which, block + first, count);
}

/* Encode block[0 .. k-1] with the standard's f1 and f2 for k */
int tb_enc_encode(int k) {
  return lgz_model_encode(k, block, streams[0], streams[1], streams[2]);
}

int tb_enc_stream(int stream, int pos) {
  if (stream < 0 || stream > 2 || pos < 0 || pos >= TB_ENC_K_MAX + 4) return 0;
  return streams[stream][pos];
}
