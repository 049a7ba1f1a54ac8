/* Legazpi-FEC reference model */
#ifndef LGZ_MODEL_H
#define LGZ_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Model state and host memory */
void lgz_model_reset(void);
void lgz_model_mem_write8(int pasid, long long addr, int value);
int lgz_model_mem_read8(int pasid, long long addr);
void lgz_model_deny_page(int pasid, long long vpn);

/* Page access (read, write) and the host's answer to a page request for it:
   code 0 SUCCESS, 1 INVALID, 2 or 3 FAILURE; a SUCCESS grants 0 the access
   asked for, 1 read and write, 2 read, 3 nothing */
void lgz_model_page_access(int pasid, long long vpn, int read, int write);
void lgz_model_page_response(int pasid, long long vpn, int code, int grant);
int lgz_model_page_state(int pasid, long long vpn);
void lgz_model_set_pr_enable(int wq, int enable);
void lgz_model_set_engine(int engine);

/* Job level: descriptor words 0..15, then run one dispatched job */
void lgz_model_set_desc_word(int index, int value);
int lgz_model_validate(void);
int lgz_model_validate_on(int pasid, int wq);
int lgz_model_run(int pasid, int wq);

/* Run with an end that the testbench imposes: status 3 (BUS_ERROR) on a
   stream, or 4 (ABORTED), which settles a TB CB without a fold */
int lgz_model_run_end(int pasid, int wq, int status_end, int stream_end);

/* Close the TB contexts of a PASID, as an abort of its row does. Until the
   next command, the CBs of the PASID that end ABORTED open no context. */
void lgz_model_close_contexts(int pasid);
void lgz_model_release_rows(void);

/* Register map of a build with dec_num decoder pipelines: kind (0 unmapped,
   1 RO, 2 RW, 3 WO, 4 statistic), reset value and writable bits */
int lgz_model_reg(int dec_num, int addr, int *reset, int *writable);
int lgz_model_cost(void);
int lgz_model_enc_cycles(int k, int f, int e, int ncb);
int lgz_model_rec_word(int index);
int lgz_model_out_bytes(void);

/* Page requests of the last run, and those answered INVALID or FAILURE */
int lgz_model_pr_requests(void);
int lgz_model_pr_failed(void);

/* Page request capacity, refused register writes and stream tags */
int lgz_model_pr_capacity(int dec_num);
int lgz_model_reg_refused(int dec_num, int addr, int value);
int lgz_model_pr_tag_valid(int dec_num, int tag);

/* Decoder level: direct inputs, bypassing rate dematching */
void lgz_model_decode_setup(int k, int f, int f1, int f2, int half_iters,
                            int window, int overlap, int stop,
                            int cb_crc24b);
void lgz_model_set_llr(int stream, int pos, int value);
int lgz_model_decode_run(void);

/* Results of the last run */
int lgz_model_lanes(void);
int lgz_model_llr(int stream, int pos);
int lgz_model_half_iters(void);
int lgz_model_apr(int half_iter, int pos);
int lgz_model_ext(int half_iter, int pos);
int lgz_model_app(int half_iter, int pos);
int lgz_model_hard(int half_iter, int pos);
int lgz_model_crc_pass(int half_iter);
int lgz_model_conflict(void);
int lgz_model_cycles(void);

#ifdef __cplusplus
}
#endif

#endif
