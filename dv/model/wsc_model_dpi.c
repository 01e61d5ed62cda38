/* =============================================================================
 * wsc_model_dpi.c: DPI-C wrapper of the slice model
 * ============================================================================= */

#include <stdlib.h>
#include <string.h>

#include "wsc_model.h"
#include "wsc_model_arith.h"
#include "wsc_model_dpi.h"

/* =============================================================================
 * Slice
 * ============================================================================= */

void *wsc_dpi_new(int symbols, int taps)
{
  return (void *)wsc_model_new(symbols, taps);
}

void wsc_dpi_free(void *model)
{
  wsc_model_free((wsc_model_t *)model);
}

void wsc_dpi_step(void *model,
                  int rst_n, int psel, int penable, int pwrite,
                  int paddr, int pwdata, int pstrb, int in_valid,
                  const int *in_re, const int *in_im,
                  int *pready, int *prdata, int *pslverr, int *out_valid,
                  int *hard, int *llr, int *pilot,
                  int *frame_start, int *format, int *irq)
{
  wsc_pins_in_t in;
  wsc_pins_out_t out;
  int p;
  int n;
  int j;

  memset(&in, 0, sizeof(in));
  in.rst_n    = rst_n != 0;
  in.psel     = psel != 0;
  in.penable  = penable != 0;
  in.pwrite   = pwrite != 0;
  in.paddr    = (uint32_t)paddr & 0xFFFu;
  in.pwdata   = (uint32_t)pwdata;
  in.pstrb    = (uint32_t)pstrb & 0xFu;
  in.in_valid = in_valid != 0;
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (n = 0; n < 2 * WSC_MAX_SYMBOLS; n++) {
      in.in_re[p][n] = (int8_t)wsc_sign_extend((uint32_t)in_re[p * 32 + n], 8);
      in.in_im[p][n] = (int8_t)wsc_sign_extend((uint32_t)in_im[p * 32 + n], 8);
    }
  }

  wsc_model_step((wsc_model_t *)model, &in, &out);

  *pready      = out.pready;
  *prdata      = (int)out.prdata;
  *pslverr     = out.pslverr;
  *out_valid   = out.out_valid;
  *frame_start = out.frame_start;
  *irq         = out.irq;
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (n = 0; n < WSC_MAX_SYMBOLS; n++) {
      hard[p * 16 + n]  = out.hard[p][n];
      if (p == 0) {
        format[n] = out.format[n];
      }
      pilot[p * 16 + n] = out.pilot[p][n];
      for (j = 0; j < WSC_LLR_LANES; j++) {
        llr[(p * 16 + n) * 6 + j] = out.llr[p][n][j];
      }
    }
  }
}

/* =============================================================================
 * Probes
 * ============================================================================= */

int wsc_dpi_coef(void *model, int idx)
{
  return (int)wsc_model_coef_word((const wsc_model_t *)model, idx);
}

int wsc_dpi_bank_epoch(void *model)
{
  return wsc_model_bank_epoch((const wsc_model_t *)model);
}

int wsc_dpi_epoch(void *model)
{
  return wsc_model_acc_epoch((const wsc_model_t *)model);
}

int wsc_dpi_acc_re(void *model, int idx)
{
  return (int)wsc_model_acc_re((const wsc_model_t *)model, idx);
}

int wsc_dpi_acc_im(void *model, int idx)
{
  return (int)wsc_model_acc_im((const wsc_model_t *)model, idx);
}

int wsc_dpi_seq_state(void *model)
{
  return wsc_model_seq_state((const wsc_model_t *)model);
}

int wsc_dpi_fast_loss(void *model)
{
  return wsc_model_fast_loss((const wsc_model_t *)model);
}

int wsc_dpi_los(void *model)
{
  return wsc_model_los((const wsc_model_t *)model);
}

int wsc_dpi_acc_saturations(void *model)
{
  return (int)wsc_model_acc_saturations((const wsc_model_t *)model);
}

int wsc_dpi_agc_gain(void *model, int pol)
{
  return wsc_model_agc_gain((const wsc_model_t *)model, pol);
}

int wsc_dpi_skew_engine(void *model)
{
  int split = 0;
  int step  = wsc_model_skew_engine((const wsc_model_t *)model, &split);

  return step == 0 ? 0 : (split ? 0x100 : 0) | step;
}

int wsc_dpi_reg(void *model, int paddr)
{
  return (int)wsc_model_read((const wsc_model_t *)model, (uint32_t)paddr, NULL);
}

int wsc_dpi_snr_writes(void *model)
{
  return (int)wsc_model_snr_writes((const wsc_model_t *)model);
}

int wsc_dpi_pilot_probe(void *model, int item)
{
  return wsc_model_pilot_probe((const wsc_model_t *)model, item);
}
