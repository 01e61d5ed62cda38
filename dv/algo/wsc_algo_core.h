/* =============================================================================
 * wsc_algo_core.h: algorithm model functions behind the entry points
 * ============================================================================= */

#ifndef WSC_ALGO_CORE_H
#define WSC_ALGO_CORE_H

#include "wsc_algo.h"

#ifdef __cplusplus
extern "C" {
#endif

wsc_algo_t *algo_create(int symbols, int taps);
void        algo_destroy(wsc_algo_t *model);
int         algo_handle_ok(const wsc_algo_t *model);
void        algo_set(wsc_algo_t *model, const char *key, double value);
double      algo_get(wsc_algo_t *model, const char *key);
void        algo_set_coef(wsc_algo_t *model, int p, int q, int t, double re, double im);
void        algo_last_x(const wsc_algo_t *model, double *re, double *im);
double      algo_pair_phase(const wsc_algo_t *model, int format, double x1_re, double x1_im,
                            double x2_re, double x2_im, int weighted);
void        algo_get_coef(wsc_algo_t *model, int p, int q, int t, double *re, double *im);
void        algo_clock(wsc_algo_t *model, int in_valid, const int *in_re, const int *in_im,
                       int format, int *out_valid, int *hard, double *llr, int *out_format);
void        algo_fail(const char *what, const char *key);

#ifdef __cplusplus
}
#endif

#endif
