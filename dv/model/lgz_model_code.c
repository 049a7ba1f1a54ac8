/* Turbo code tables and helpers */
#include "lgz_model_int.h"
#include "lgz_model_util.h"

/* QPP coefficients f1, f2 for the 188 LTE block sizes, in size order */
static const uint16_t qpp_table[188][2] = {
    {3, 10},    {7, 12},    {19, 42},   {7, 16},    {7, 18},    {11, 20},
    {5, 22},    {11, 24},   {7, 26},    {41, 84},   {103, 90},  {15, 32},
    {9, 34},    {17, 108},  {9, 38},    {21, 120},  {101, 84},  {21, 44},
    {57, 46},   {23, 48},   {13, 50},   {27, 52},   {11, 36},   {27, 56},
    {85, 58},   {29, 60},   {33, 62},   {15, 32},   {17, 198},  {33, 68},
    {103, 210}, {19, 36},   {19, 74},   {37, 76},   {19, 78},   {21, 120},
    {21, 82},   {115, 84},  {193, 86},  {21, 44},   {133, 90},  {81, 46},
    {45, 94},   {23, 48},   {243, 98},  {151, 40},  {155, 102}, {25, 52},
    {51, 106},  {47, 72},   {91, 110},  {29, 168},  {29, 114},  {247, 58},
    {29, 118},  {89, 180},  {91, 122},  {157, 62},  {55, 84},   {31, 64},
    {17, 66},   {35, 68},   {227, 420}, {65, 96},   {19, 74},   {37, 76},
    {41, 234},  {39, 80},   {185, 82},  {43, 252},  {21, 86},   {155, 44},
    {79, 120},  {139, 92},  {23, 94},   {217, 48},  {25, 98},   {17, 80},
    {127, 102}, {25, 52},   {239, 106}, {17, 48},   {137, 110}, {215, 112},
    {29, 114},  {15, 58},   {147, 118}, {29, 60},   {59, 122},  {65, 124},
    {55, 84},   {31, 64},   {17, 66},   {171, 204}, {67, 140},  {35, 72},
    {19, 74},   {39, 76},   {19, 78},   {199, 240}, {21, 82},   {211, 252},
    {21, 86},   {43, 88},   {149, 60},  {45, 92},   {49, 846},  {71, 48},
    {13, 28},   {17, 80},   {25, 102},  {183, 104}, {55, 954},  {127, 96},
    {27, 110},  {29, 112},  {29, 114},  {57, 116},  {45, 354},  {31, 120},
    {59, 610},  {185, 124}, {113, 420}, {31, 64},   {17, 66},   {171, 136},
    {209, 420}, {253, 216}, {367, 444}, {265, 456}, {181, 468}, {39, 80},
    {27, 164},  {127, 504}, {143, 172}, {43, 88},   {29, 300},  {45, 92},
    {157, 188}, {47, 96},   {13, 28},   {111, 240}, {443, 204}, {51, 104},
    {51, 212},  {451, 192}, {257, 220}, {57, 336},  {313, 228}, {271, 232},
    {179, 236}, {331, 120}, {363, 244}, {375, 248}, {127, 168}, {31, 64},
    {33, 130},  {43, 264},  {33, 134},  {477, 408}, {35, 138},  {233, 280},
    {357, 142}, {337, 480}, {37, 146},  {71, 444},  {71, 120},  {37, 152},
    {39, 462},  {127, 234}, {39, 158},  {39, 80},   {31, 96},   {113, 902},
    {41, 166},  {251, 336}, {43, 170},  {21, 86},   {43, 174},  {45, 176},
    {45, 178},  {161, 120}, {89, 182},  {323, 184}, {47, 186},  {23, 94},
    {47, 190},  {263, 480}};

/* Column permutation of the sub-block interleaver */
static const uint8_t column_perm[32] = {
    0, 16, 8,  24, 4, 20, 12, 28, 2, 18, 10, 26, 6, 22, 14, 30,
    1, 17, 9,  25, 5, 21, 13, 29, 3, 19, 11, 27, 7, 23, 15, 31};

int lgz_k_index(int k) {
  if (k >= 40 && k <= 512 && k % 8 == 0) return (k - 40) / 8;
  if (k > 512 && k <= 1024 && k % 16 == 0) return 59 + (k - 512) / 16;
  if (k > 1024 && k <= 2048 && k % 32 == 0) return 91 + (k - 1024) / 32;
  if (k > 2048 && k <= 6144 && k % 64 == 0) return 123 + (k - 2048) / 64;
  return -1;
}

int lgz_model_k_size(int index) {
  if (index < 0 || index >= 188) return -1;
  if (index < 60) return 40 + 8 * index;
  if (index < 92) return 512 + 16 * (index - 59);
  if (index < 124) return 1024 + 32 * (index - 91);
  return 2048 + 64 * (index - 123);
}

int lgz_model_qpp_f1(int k) {
  int index = lgz_k_index(k);
  return index < 0 ? -1 : qpp_table[index][0];
}

int lgz_model_qpp_f2(int k) {
  int index = lgz_k_index(k);
  return index < 0 ? -1 : qpp_table[index][1];
}

int lgz_lanes_for(int k) {
  if (k % 32 == 0) return 16;
  if (k % 16 == 0) return 8;
  return 4;
}

int lgz_sat(int value, int limit) {
  if (value > limit) return limit;
  if (value < -limit) return -limit;
  return value;
}

int lgz_asr(int value, int shift) {
  if (value >= 0) return value >> shift;
  return -((-value + (1 << shift) - 1) >> shift);
}

uint32_t lgz_crc_bits(uint32_t poly, const uint8_t *bits, int count) {
  uint32_t crc = 0;
  for (int i = 0; i < count; i++) {
    uint32_t feedback = ((crc >> 23) ^ bits[i]) & 1u;
    crc = (crc << 1) & 0xFFFFFFu;
    if (feedback) crc ^= poly;
  }
  return crc;
}

/* Multiply a remainder by x^count modulo the generator */
uint32_t lgz_crc_shift(uint32_t poly, uint32_t crc, int count) {
  for (int i = 0; i < count; i++) {
    uint32_t top = (crc >> 23) & 1u;
    crc = (crc << 1) & 0xFFFFFFu;
    if (top) crc ^= poly;
  }
  return crc;
}

int lgz_model_crc24(int which, const unsigned char *bits, int count) {
  return (int)lgz_crc_bits(which ? LGZ_CRC24B : LGZ_CRC24A, bits, count);
}

int lgz_cb_build(int k, int f, uint16_t *map) {
  int length = k + 4;
  int rows = (length + 31) / 32;
  int kpi = 32 * rows;
  int dummies = kpi - length;

  /* Map systematic and both parity sub-blocks */
  for (int index = 0; index < kpi; index++) {
    int column = column_perm[index / rows];
    int row = index % rows;
    int y01 = column + 32 * row;
    int y2 = (column + 32 * row + 1) % kpi;
    int d01 = y01 - dummies;
    int d2 = y2 - dummies;
    map[index] = (d01 < 0 || d01 < f) ? LGZ_CB_NULL : (uint16_t)d01;
    map[kpi + 2 * index] =
        (d01 < 0 || d01 < f) ? LGZ_CB_NULL : (uint16_t)((1 << 13) | d01);
    map[kpi + 2 * index + 1] =
        d2 < 0 ? LGZ_CB_NULL : (uint16_t)((2 << 13) | d2);
  }
  return 3 * kpi;
}

void lgz_enc_turbo(int k, int f1, int f2, const uint8_t *bits, uint8_t *d0,
                   uint8_t *d1, uint8_t *d2) {
  int r1[3] = {0, 0, 0};
  int r2[3] = {0, 0, 0};

  /* Run both constituent encoders */
  for (int i = 0; i < k; i++) {
    long long x = (long long)i;
    int perm = (int)((f1 * x + f2 * x % k * x) % k);
    int u1 = bits[i];
    int u2 = bits[perm];
    int a1 = u1 ^ r1[1] ^ r1[2];
    int a2 = u2 ^ r2[1] ^ r2[2];
    d0[i] = (uint8_t)u1;
    d1[i] = (uint8_t)(a1 ^ r1[0] ^ r1[2]);
    d2[i] = (uint8_t)(a2 ^ r2[0] ^ r2[2]);
    r1[2] = r1[1];
    r1[1] = r1[0];
    r1[0] = a1;
    r2[2] = r2[1];
    r2[1] = r2[0];
    r2[0] = a2;
  }

  /* Terminate each encoder in three steps */
  int tail_x[2][3];
  int tail_z[2][3];
  for (int code = 0; code < 2; code++) {
    int *reg = code ? r2 : r1;
    for (int t = 0; t < 3; t++) {
      tail_x[code][t] = reg[1] ^ reg[2];
      tail_z[code][t] = reg[0] ^ reg[2];
      reg[2] = reg[1];
      reg[1] = reg[0];
      reg[0] = 0;
    }
  }

  /* Interlace the tail bits */
  for (int code = 0; code < 2; code++) {
    int base = k + 2 * code;
    d0[base] = (uint8_t)tail_x[code][0];
    d1[base] = (uint8_t)tail_z[code][0];
    d2[base] = (uint8_t)tail_x[code][1];
    d0[base + 1] = (uint8_t)tail_z[code][1];
    d1[base + 1] = (uint8_t)tail_x[code][2];
    d2[base + 1] = (uint8_t)tail_z[code][2];
  }
}
