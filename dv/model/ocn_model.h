#ifndef OCN_MODEL_H
#define OCN_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Wide message arguments are packed structs of ocn_pkg passed as 32-bit
 * words, least significant word first (the svBitVecVal layout). Every call
 * carries the cycle of the handshake it reports, and calls are made in cycle
 * order. Mismatches are collected as error messages.
 */

/* setup and status */
void ocn_model_sizes(int num_func, int num_ioq, int num_vec, int num_ns, int num_tag, int fetch_slots,
                     int data_slots);
void ocn_model_init(int sgl_en, int pi_en, int virt_en);
void ocn_model_hw_reset(long long cycle);
void ocn_model_set_verbose(int level);
int ocn_model_error_count(void);
const char *ocn_model_error(int index);
void ocn_model_fail(const char *message);
void ocn_model_clear_errors(void);
int ocn_model_pending(void);
const char *ocn_model_pending_text(void);
int ocn_model_final(void);

/* memory images */
void ocn_model_host_sw_write(long long addr, int value);
void ocn_model_buf_sw_write(long long addr, int value);
int ocn_model_host_peek(long long addr);
int ocn_model_buf_peek(long long addr);
void ocn_model_host_error_range(long long addr, long long length, int on_read, int on_write);
void ocn_model_buf_error_range(long long addr, long long length, int on_read, int on_write);
void ocn_model_host_final_byte(long long addr, int value);
void ocn_model_buf_final_byte(long long addr, int value);

/* bar0 and configuration levels */
void ocn_model_bar_write(long long cycle, int addr, long long data, int strb);
void ocn_model_bar_read(long long cycle, int addr, long long data);
void ocn_model_bar_peek(long long cycle, int addr, long long *data, long long *dont_care);
/* the same for a read whose AR handshake was at ar_cycle */
void ocn_model_bar_read_at(long long cycle, long long ar_cycle, int addr, long long data);
void ocn_model_bar_peek_at(long long cycle, long long ar_cycle, int addr, long long *data, long long *dont_care);
void ocn_model_levels(long long cycle, long long msix_en, long long func_mask);

/* firmware and back-end queues */
void ocn_model_ctl_req(long long cycle, const uint32_t *req);
void ocn_model_ctl_rsp(long long cycle, const uint32_t *rsp);
void ocn_model_adm_cmd(long long cycle, const uint32_t *msg);
void ocn_model_be_cmd(long long cycle, const uint32_t *msg);
void ocn_model_xfer_msg(long long cycle, int source, const uint32_t *msg);
void ocn_model_xfer_done(long long cycle, int source, const uint32_t *msg);
void ocn_model_evt(long long cycle, const uint32_t *msg);

/* host and buffer write bursts, one call per W beat */
void ocn_model_host_wbeat(long long cycle, int seq, long long aw_cycle, long long addr, int func,
                          const uint32_t *data, const uint32_t *strb, int last);
void ocn_model_host_b(long long cycle, int seq, int resp);
void ocn_model_host_aw(long long cycle, int seq, int beats);
void ocn_model_host_cycle(long long cycle, int aw_stall);
void ocn_model_buf_wbeat(long long cycle, int seq, long long aw_cycle, long long addr,
                         const uint32_t *data, const uint32_t *strb, int last);
void ocn_model_buf_b(long long cycle, int seq, int resp);

/* host read bursts, one call per AR handshake and one per last R beat */
void ocn_model_host_ar(long long cycle, long long addr, int beats, int func);
void ocn_model_host_rlast(long long cycle, long long addr, int func);

/* queries for tests */
int ocn_model_csts(int func);
int ocn_model_msix_sent(int func, int vector);
int ocn_model_msix_expected(int func, int vector);
int ocn_model_pba(int func, int vector);
int ocn_model_events_seen(int func, int etype);
int ocn_model_cq_peak(int func, int qid);

/* source codes of xfer messages */
#define OCN_SRC_BE 0
#define OCN_SRC_FW 1

/* prp walk, exposed for the model unit test */
typedef struct {
  uint64_t addr;
  uint32_t length;
  int bucket;
} ocn_seg_t;

int ocn_model_prp_walk(uint64_t prp1, uint64_t prp2, unsigned mps, uint32_t host_len, uint32_t offset,
                       uint32_t length, ocn_seg_t *segs, int max_segs, int *nsegs);

/* host memory as the walks see it */
int ocn_model_host_read_fails(long long addr, long long length);

/* sgl walk, in ocn_model_sgl.c */
int ocn_model_sgl_walk(const uint8_t *sgl1, int b2h, uint32_t offset, uint32_t length, ocn_seg_t *segs,
                       int max_segs, int *nsegs);

/* protection information, in ocn_model_pi.c */
typedef struct {
  int type, blk4k, pract, prchk;
  uint32_t ilbrt;
  uint16_t lbat, lbatm;
} ocn_pi_t;

uint16_t ocn_model_crc16(const uint8_t *data, uint32_t length);
int ocn_model_crc16_words(const uint32_t *words, int length);
uint32_t ocn_model_pi_buf_len(const ocn_pi_t *pi, uint32_t host_bytes);
int ocn_model_pi_move(const ocn_pi_t *pi, int b2h, uint32_t offset, const uint8_t *src, uint32_t src_len,
                      uint8_t *dst);
/* the transfer's first failing block of the last move, counted from its start, or -1 */
extern int ocn_model_pi_failed_block;

#ifdef __cplusplus
}
#endif

#endif
