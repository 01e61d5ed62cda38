/* =============================================================================
 * wsc_model_dpi.h: DPI-C functions of the slice and stage models
 * ============================================================================= */

#ifndef WSC_MODEL_DPI_H
#define WSC_MODEL_DPI_H

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Slice
 * ============================================================================= */

/* Sample arrays are indexed pol*32 + sample, symbol arrays pol*16 + symbol
 * and LLR lanes (pol*16 + symbol)*6 + lane, for both builds. format holds
 * the format of each symbol, 16 entries. */
void *wsc_dpi_new(int symbols, int taps);
void  wsc_dpi_free(void *model);
void  wsc_dpi_step(void *model,
                   int rst_n, int psel, int penable, int pwrite,
                   int paddr, int pwdata, int pstrb, int in_valid,
                   const int *in_re, const int *in_im,
                   int *pready, int *prdata, int *pslverr, int *out_valid,
                   int *hard, int *llr, int *pilot,
                   int *frame_start, int *format, int *irq);

/* Probes of the state held in the current clock, that is after the last
 * step. None of them changes the model. */

/* Active bank word idx = (2p + q)T + t, RE in 11:0 and IM in 27:16 */
int wsc_dpi_coef(void *model, int idx);
/* Epoch of the active bank */
int wsc_dpi_bank_epoch(void *model);
/* Accumulator epoch, which advances at the end of the operation clock.
 * STATUS.EPOCH reads the epoch of the active bank (wsc_dpi_bank_epoch). */
int wsc_dpi_epoch(void *model);
/* Accumulator acc_pq[t] of word idx, real and imaginary part */
int wsc_dpi_acc_re(void *model, int idx);
int wsc_dpi_acc_im(void *model, int idx);
/* Sequencer state (seq_state_e) */
int wsc_dpi_seq_state(void *model);
/* Fast-loss and loss-of-signal flags */
int wsc_dpi_fast_loss(void *model);
int wsc_dpi_los(void *model);
/* Updates with a saturated accumulator since hard reset, never cleared */
int wsc_dpi_acc_saturations(void *model);
/* AGC gain G of a polarization, unity 256 */
int wsc_dpi_agc_gain(void *model, int pol);
/* Step of the skew engine plus one (0 when idle), with bit 8 set for a
 * split job */
int wsc_dpi_skew_engine(void *model);
/* Register read at a byte address, as an APB read would return it */
int wsc_dpi_reg(void *model, int paddr);
int wsc_dpi_pilot_probe(void *model, int item);
int wsc_dpi_snr_writes(void *model);

/* =============================================================================
 * Blind error and gradient engine stage
 * ============================================================================= */

/* cfg uses the WSC_CFG_* word layout. r arrays are q*32 + sample, x arrays
 * p*16 + symbol, stage and coef arrays (2p + q)T + t. */
void *wsc_dpi_adapt_new(int symbols, int taps);
void  wsc_dpi_adapt_free(void *stage);
void  wsc_dpi_adapt_step(void *stage,
                         int rst_n, int clear, const int *cfg, int cfg_commit,
                         int adapt, int freeze,
                         int r_valid, const int *r_re, const int *r_im,
                         int x_valid, const int *x_re, const int *x_im,
                         int x_format, int x_frame_start, int x_epoch,
                         int op_load, const int *stage_re, const int *stage_im,
                         int op_reinit, int op_rotate, int rot_angle,
                         int *sel_slot, int *op_ack, int *op_cancel, int *acc_sat,
                         int *coef_re, int *coef_im, int *coef_epoch, int *coef_load,
                         int *acc_epoch);
int   wsc_dpi_adapt_acc_re(void *stage, int idx);
int   wsc_dpi_adapt_acc_im(void *stage, int idx);

/* =============================================================================
 * Adaptation units one by one
 * ============================================================================= */

/* Error arrays are p*4 + slot. The configuration fields outside the cfg
 * words (mu_dd, mu_dpc, dpc_weight, fls_pairs, fls_margin) are separate
 * arguments. short_dec is (i*2 + p)*4 + s, as the carrier stage gives it. */
void *wsc_dpi_grad_new(int symbols, int taps);
void  wsc_dpi_grad_free(void *stage);
void  wsc_dpi_grad_step(void *stage,
                        int rst_n, int clear, const int *cfg, int mu_dd, int mu_dpc,
                        int cfg_commit, int adapt, int err_mode, int dpc_en, int freeze,
                        int r_valid, const int *r_re, const int *r_im, int x_valid,
                        int e_valid, const int *e_re, const int *e_im, int e_epoch,
                        int dd_valid, const int *dd_re, const int *dd_im, int dd_epoch,
                        int dpc_valid, int dpc_phase, int dpc_epoch,
                        int op_load, const int *stage_re, const int *stage_im,
                        int op_reinit, int centre_shift, int op_shift, int shift_0,
                        int shift_1, int op_rotate, int rot_angle,
                        int *sel_slot, int *op_ack, int *op_cancel, int *acc_sat,
                        int *coef_re, int *coef_im, int *coef_epoch, int *coef_delay, int *coef_load,
                        int *acc_epoch);
int   wsc_dpi_grad_acc_re(void *stage, int idx);
int   wsc_dpi_grad_acc_im(void *stage, int idx);
/* Accumulator epoch held in the current clock, and updates since reset */
int   wsc_dpi_grad_acc_epoch(void *stage);
int   wsc_dpi_grad_updates(void *stage);

void *wsc_dpi_blind_new(int symbols);
void  wsc_dpi_blind_free(void *stage);
void  wsc_dpi_blind_step(void *stage,
                         int rst_n, int clear, const int *cfg, int dpc_weight,
                         int err_mode, int dpc_en,
                         int x_valid, const int *x_re, const int *x_im,
                         int x_format, int x_epoch, const int *sel_slot,
                         int *e_valid, int *e_re, int *e_im, int *e_epoch,
                         int *pair_valid, int *pair_angle, int *pair_ring0, int *pair_ring1,
                         int *pair_format, int *pair_epoch,
                         int *dpc_valid, int *dpc_phase, int *dpc_epoch);

void *wsc_dpi_fls_new(void);
void  wsc_dpi_fls_free(void *stage);
void  wsc_dpi_fls_step(void *stage,
                       int rst_n, int clear, int format, int fls_pairs, int fls_margin,
                       int acc_epoch, int hold,
                       int pair_valid, int pair_angle, int pair_ring0, int pair_ring1,
                       int pair_format, int pair_epoch, int fls_start,
                       int *fls_busy, int *fls_done, int *fls_best, int *fls_rotated,
                       int *rot_req_valid, int *rot_req_angle, int *rot_req_epoch);

void *wsc_dpi_dd_new(int symbols);
void  wsc_dpi_dd_free(void *stage);
void  wsc_dpi_dd_step(void *stage,
                      int rst_n, int clear, int x_valid, const int *x_re, const int *x_im,
                      int x_format, int x_epoch, const int *sel_slot,
                      int short_valid, int short_phase, const int *short_dec,
                      int *dd_valid, int *dd_re, int *dd_im, int *dd_epoch);

/* =============================================================================
 * Carrier recovery stage
 * ============================================================================= */

/* x and z arrays are p*16 + symbol, short_dec (i*2 + p)*4 + s. */
void *wsc_dpi_carrier_new(int symbols);
void  wsc_dpi_carrier_free(void *stage);
void  wsc_dpi_carrier_step(void *stage,
                           int rst_n, int clear, int bps_half,
                           int x_valid, const int *x_re, const int *x_im,
                           int x_format, int x_frame_start, int x_epoch,
                           const int *sel_slot,
                           int *z_valid, int *z_re, int *z_im,
                           int *z_format, int *z_frame_start, int *z_epoch,
                           int *phase, int *short_valid, int *short_phase,
                           int *short_dec);
/* Saturation flag of z given by the last step */
int   wsc_dpi_carrier_zsat(void *stage);

/* =============================================================================
 * Pilot unit stage
 * ============================================================================= */

/* z, zp and zp_pilot arrays are p*16 + symbol; tags hold format,
 * frame_start, epoch, frame_pos and frame_num; status holds lock,
 * number_valid, swap, quad_x, quad_y, position, wrong_data, phase_ok and
 * frame_num; events lock, unlock, slip, wrong and duplicate; align valid,
 * pos_delta, num_delta and lane. */
void *wsc_dpi_pilot_new(int symbols);
void  wsc_dpi_pilot_free(void *stage);
void  wsc_dpi_pilot_step(void *stage, int rst_n, int clear, int lock_frames, int unlock_frames,
                         int slip_pilots, int dup_frames, int err_thresh, int phase_thresh,
                         int format,
                         int z_valid, const int *z_re, const int *z_im, const int *z_tag,
                         int *zp_valid, int *zp_re, int *zp_im, int *zp_tag, int *zp_pilot,
                         int *status, int *events, int *align);

/* =============================================================================
 * Tap monitor
 * ============================================================================= */

/* One evaluation of the tap monitor on coefficient arrays (2p + q)T + t and
 * the AGC gains (unity 256): result holds valid, PDL, DGD and the row
 * delays of rows 0 and 1 in quarter taps */
void wsc_dpi_mon_taps(int taps, const int *coef_re, const int *coef_im, const int *gain,
                      int *result);

/* =============================================================================
 * Singularity check
 * ============================================================================= */

/* Steps 1 to 4 of the singularity check on the matrix 2p + q: terms holds
 * D and q */
void wsc_dpi_sing_terms(const int *m_re, const int *m_im, long long *terms);

#ifdef __cplusplus
}
#endif

#endif
