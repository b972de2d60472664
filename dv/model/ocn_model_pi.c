#include "ocn_model.h"

#include <string.h>

#define PI_BYTES 8
#define CRC16_T10_POLY 0x8BB7u

enum { ST_GUARD = 0x4282, ST_APPTAG = 0x4283, ST_REFTAG = 0x4284 };

/* one bit at a time, most significant bit of each byte first */
uint16_t ocn_model_crc16(const uint8_t *data, uint32_t length) {
  uint32_t crc = 0, i;
  int b;
  for (i = 0; i < length; i++)
    for (b = 7; b >= 0; b--) {
      uint32_t feedback = ((crc >> 15) ^ ((uint32_t)data[i] >> b)) & 1u;
      crc = (crc << 1) & 0xFFFFu;
      if (feedback) crc ^= CRC16_T10_POLY;
    }
  return (uint16_t)crc;
}

/* for the testbench: bytes packed little-endian in 32-bit words, as a packed vector over DPI-C */
int ocn_model_crc16_words(const uint32_t *words, int length) {
  uint8_t block[4096];
  int i;
  if (length < 0 || length > 4096) return -1;
  for (i = 0; i < length; i++) block[i] = (uint8_t)(words[i >> 2] >> ((i & 3) * 8));
  return ocn_model_crc16(block, (uint32_t)length);
}

static uint32_t block_size(const ocn_pi_t *pi) { return pi->blk4k ? 4096u : 512u; }

static uint32_t host_block(const ocn_pi_t *pi) { return block_size(pi) + (pi->pract ? 0u : PI_BYTES); }

uint32_t ocn_model_pi_buf_len(const ocn_pi_t *pi, uint32_t host_bytes) {
  if (!pi->pract) return host_bytes;
  return host_bytes + host_bytes / block_size(pi) * PI_BYTES;
}

static uint32_t expected_reftag(const ocn_pi_t *pi, uint32_t index) {
  return pi->type == 3 ? pi->ilbrt : pi->ilbrt + index;
}

static void put_be(uint8_t *p, uint32_t value, int bytes) {
  int i;
  for (i = 0; i < bytes; i++) p[i] = (uint8_t)(value >> (8 * (bytes - 1 - i)));
}

static uint32_t get_be(const uint8_t *p, int bytes) {
  uint32_t value = 0;
  int i;
  for (i = 0; i < bytes; i++) value = (value << 8) | p[i];
  return value;
}

static int check_block(const ocn_pi_t *pi, const uint8_t *data, uint32_t index) {
  const uint8_t *tuple = data + block_size(pi);
  uint32_t guard = get_be(tuple, 2), apptag = get_be(tuple + 2, 2), reftag = get_be(tuple + 4, 4);

  /* escape values switch every check off for the block */
  if (apptag == 0xFFFFu && (pi->type != 3 || reftag == 0xFFFFFFFFu)) return 0;

  if ((pi->prchk & 4) && guard != ocn_model_crc16(data, block_size(pi))) return ST_GUARD;
  if ((pi->prchk & 2) && (apptag & pi->lbatm) != ((uint32_t)pi->lbat & pi->lbatm)) return ST_APPTAG;
  if ((pi->prchk & 1) && pi->type != 3 && reftag != expected_reftag(pi, index)) return ST_REFTAG;
  return 0;
}

/*
 * Moves one transfer's blocks from src to dst: the host stream to the buffer
 * stream for H2B, the other way for B2H. Returns the status of the first
 * failing block in data order, or 0. The block index counts from the start
 * of the command's host data.
 */
int ocn_model_pi_failed_block = -1;

int ocn_model_pi_move(const ocn_pi_t *pi, int b2h, uint32_t offset, const uint8_t *src, uint32_t src_len,
                      uint8_t *dst) {
  uint32_t size = block_size(pi);
  uint32_t first = offset / host_block(pi);
  uint32_t in_step = (pi->pract && !b2h) ? size : size + PI_BYTES;
  uint32_t blocks = src_len / in_step, k;
  int status = 0;

  ocn_model_pi_failed_block = -1;
  for (k = 0; k < blocks; k++) {
    const uint8_t *in = src + (uint64_t)k * in_step;
    uint32_t index = first + k;
    if (pi->pract && !b2h) {
      uint8_t *out = dst + (uint64_t)k * (size + PI_BYTES);
      memcpy(out, in, size);
      put_be(out + size, ocn_model_crc16(in, size), 2);
      put_be(out + size + 2, pi->lbat, 2);
      put_be(out + size + 4, expected_reftag(pi, index), 4);
      continue;
    }
    if (!status) {
      status = check_block(pi, in, index);
      if (status) ocn_model_pi_failed_block = (int)k;
    }
    if (pi->pract)
      memcpy(dst + (uint64_t)k * size, in, size);
    else
      memcpy(dst + (uint64_t)k * in_step, in, in_step);
  }
  return status;
}
