#include "ocn_model.h"

enum {
  SGL_DATA_BLOCK = 0x0,
  SGL_BIT_BUCKET = 0x1,
  SGL_SEGMENT = 0x2,
  SGL_LAST_SEGMENT = 0x3
};

enum {
  ST_DATA_XFER = 0x4004,
  ST_SEGMENT_INVALID = 0x400D,
  ST_LENGTH_INVALID = 0x400F,
  ST_TYPE_INVALID = 0x4011
};

#define SGL_NO_DATA_LIMIT 16
#define SGL_READ_AHEAD 16

static uint32_t le32(const uint8_t *p) {
  return (uint32_t)p[0] | ((uint32_t)p[1] << 8) | ((uint32_t)p[2] << 16) | ((uint32_t)p[3] << 24);
}

static uint64_t le64(const uint8_t *p) { return (uint64_t)le32(p) | ((uint64_t)le32(p + 4) << 32); }

static void put_seg(ocn_seg_t *segs, int max_segs, int *nsegs, uint64_t addr, uint64_t length, int bucket) {
  ocn_seg_t *last = *nsegs > 0 && *nsegs <= max_segs ? &segs[*nsegs - 1] : 0;
  if (length == 0) return;
  if (last && last->bucket == bucket && (bucket || last->addr + last->length == addr)) {
    last->length += (uint32_t)length;
    return;
  }
  if (*nsegs < max_segs) {
    segs[*nsegs].addr = addr;
    segs[*nsegs].length = (uint32_t)length;
    segs[*nsegs].bucket = bucket;
  }
  (*nsegs)++;
}

/*
 * Walks the SGL from SGL1 over host data bytes offset to offset + length - 1
 * and returns the status of the first failing descriptor in walk order, or 0.
 * Segments of the bytes covered before a failure are left in segs, so a
 * failed B2H transfer knows which host bytes may have landed.
 *
 * Each list read starts at the descriptor the walk needs next and holds 16
 * descriptors or the rest of the segment, whichever is fewer. An error in any
 * beat of the read fails the walk at its first descriptor, also when the
 * failing beat holds only descriptors past the host data.
 */
int ocn_model_sgl_walk(const uint8_t *sgl1, int b2h, uint32_t offset, uint32_t length, ocn_seg_t *segs,
                       int max_segs, int *nsegs) {
  uint64_t pos = 0, end = (uint64_t)offset + length;
  uint64_t seg_addr = 0, seg_left = 0;
  uint64_t read_left = 0;
  int in_segment = 0, in_last = 0, no_data = 0;
  uint8_t desc[16];
  int i, status;

  *nsegs = 0;
  for (i = 0; i < 16; i++) desc[i] = sgl1[i];

  for (;;) {
    unsigned type = desc[15] >> 4, subtype = desc[15] & 0xF;
    uint64_t addr = le64(desc);
    uint32_t len = le32(desc + 8);

    if (subtype != 0) {
      status = ST_TYPE_INVALID;
      break;
    }
    status = 0;
    switch (type) {
      case SGL_DATA_BLOCK:
      case SGL_BIT_BUCKET:
        if (type == SGL_BIT_BUCKET && !b2h) {
          status = ST_TYPE_INVALID;
          break;
        }
        if (type == SGL_DATA_BLOCK && len > 0) no_data = 0;
        if (pos + len > offset && pos < end) {
          uint64_t from = pos > offset ? pos : offset;
          uint64_t to = pos + len < end ? pos + len : end;
          put_seg(segs, max_segs, nsegs, addr + (from - pos), to - from, type == SGL_BIT_BUCKET);
        }
        pos += len;
        break;

      case SGL_SEGMENT:
      case SGL_LAST_SEGMENT:
        if (in_last || (in_segment && seg_left > 1) || len == 0 || (len & 15) || (addr & 7) ||
            ++no_data >= SGL_NO_DATA_LIMIT) {
          status = ST_SEGMENT_INVALID;
          break;
        }
        in_segment = 1;
        in_last = type == SGL_LAST_SEGMENT;
        seg_addr = addr;
        seg_left = (uint64_t)len / 16 + 1;
        break;

      default:
        status = ST_TYPE_INVALID;
        break;
    }
    if (status || pos >= end) break;

    /* next descriptor, or the end of the list */
    if (in_segment) seg_left--;
    if (!in_segment || seg_left == 0) {
      status = ST_LENGTH_INVALID;
      break;
    }
    if (read_left == 0) {
      read_left = seg_left < SGL_READ_AHEAD ? seg_left : SGL_READ_AHEAD;
      if (ocn_model_host_read_fails((long long)seg_addr, (long long)(16 * read_left))) return ST_DATA_XFER;
    }
    read_left--;
    for (i = 0; i < 16; i++) desc[i] = (uint8_t)ocn_model_host_peek((long long)(seg_addr + (uint64_t)i));
    seg_addr += 16;
  }
  return status;
}
