/* =============================================================================
 * wsc_model.h: bit-exact transaction model of the slice
 * ============================================================================= */

#ifndef WSC_MODEL_H
#define WSC_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define WSC_MAX_SYMBOLS 16
#define WSC_NUM_POL     2
#define WSC_LLR_LANES   6

/* Pins of one clock, as driven during that clock */
typedef struct {
  int      rst_n;
  int      psel;
  int      penable;
  int      pwrite;
  uint32_t paddr;
  uint32_t pwdata;
  uint32_t pstrb;
  int      in_valid;
  /* [pol][sample], 2S samples used */
  int8_t   in_re[WSC_NUM_POL][2 * WSC_MAX_SYMBOLS];
  int8_t   in_im[WSC_NUM_POL][2 * WSC_MAX_SYMBOLS];
} wsc_pins_in_t;

/* Outputs seen during that clock */
typedef struct {
  int      pready;
  uint32_t prdata;
  int      pslverr;
  int      out_valid;
  /* [pol][symbol], S symbols used */
  uint8_t  hard[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  int8_t   llr[WSC_NUM_POL][WSC_MAX_SYMBOLS][WSC_LLR_LANES];
  uint8_t  pilot[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  int      frame_start;
  int      format[WSC_MAX_SYMBOLS];
  int      irq;
} wsc_pins_out_t;

typedef struct wsc_model wsc_model_t;

/* A new model starts in hard reset state. */
wsc_model_t *wsc_model_new(int symbols, int taps);
void         wsc_model_free(wsc_model_t *model);

/* One clock: the outputs seen during the clock for these inputs, then the
 * state after the rising edge that ends it. */
void wsc_model_step(wsc_model_t *model, const wsc_pins_in_t *in, wsc_pins_out_t *out);

/* Probes of the state held in the current clock, that is after the last
 * step. Coefficient word idx = (2p + q)T + t. */
uint32_t wsc_model_coef_word(const wsc_model_t *model, int idx);
int      wsc_model_bank_epoch(const wsc_model_t *model);
int      wsc_model_acc_epoch(const wsc_model_t *model);
int32_t  wsc_model_acc_re(const wsc_model_t *model, int idx);
int32_t  wsc_model_acc_im(const wsc_model_t *model, int idx);
int      wsc_model_seq_state(const wsc_model_t *model);
/* Step of the skew alignment engine held in the clock plus one, 0 when
 * idle, and the kind of its job (1 for a split) */
int      wsc_model_skew_engine(const wsc_model_t *model, int *split);
int      wsc_model_fast_loss(const wsc_model_t *model);
int      wsc_model_los(const wsc_model_t *model);
uint32_t wsc_model_acc_saturations(const wsc_model_t *model);
int      wsc_model_agc_gain(const wsc_model_t *model, int pol);
/* Register value at a byte address as a read returns it; err is set for an
 * access that fails */
uint32_t wsc_model_read(const wsc_model_t *model, uint32_t paddr, int *err);
/* SNR results written since reset, counted for test timing */
uint32_t wsc_model_snr_writes(const wsc_model_t *model);
/* Pilot unit hunt state (WSC_PILOT_PROBE_* of the pilot stage model) */
int      wsc_model_pilot_probe(const wsc_model_t *model, int item);
/* Latency L in clocks */
int      wsc_model_latency(const wsc_model_t *model);

#ifdef __cplusplus
}
#endif

#endif
