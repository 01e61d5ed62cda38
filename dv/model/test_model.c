/* =============================================================================
 * test_model.c: self-test of the slice model
 * ============================================================================= */

#include <complex.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "wsc_model.h"
#include "wsc_model_adapt.h"
#include "wsc_model_blind.h"
#include "wsc_model_dd.h"
#include "wsc_model_fls.h"
#include "wsc_model_arith.h"
#include "wsc_model_carrier.h"
#include "wsc_model_ctrl.h"
#include "wsc_model_dpi.h"
#include "wsc_model_pilot.h"
#include "wsc_model_units.h"

static int failures;
static int checks;

#define CHECK_EQ(what, got, want)                                                      \
  do {                                                                                 \
    long long got_v  = (long long)(got);                                               \
    long long want_v = (long long)(want);                                              \
    checks++;                                                                          \
    if (got_v != want_v) {                                                             \
      failures++;                                                                      \
      printf("FAIL %s:%d %s: got %lld, want %lld\n", __FILE__, __LINE__, what, got_v,  \
             want_v);                                                                  \
    }                                                                                  \
  } while (0)

/* =============================================================================
 * Slice driver
 * ============================================================================= */

typedef struct {
  wsc_model_t   *model;
  int            symbols;
  long           clock;
  wsc_pins_in_t  in;
  wsc_pins_out_t out;
  /* clock at which each output block entered, by arrival order */
  long           entered[4096];
  int            entered_count;
} bench_t;

static void bench_open(bench_t *b, int symbols, int taps)
{
  memset(b, 0, sizeof(*b));
  b->model   = wsc_model_new(symbols, taps);
  b->symbols = symbols;
  if (b->model == NULL) {
    printf("FAIL model construction\n");
    exit(1);
  }
}

/* Constant block on the port */
static void bench_block(bench_t *b, int valid, int re, int im)
{
  int p;
  int n;

  b->in.in_valid = valid;
  for (p = 0; p < WSC_NUM_POL; p++) {
    for (n = 0; n < 2 * WSC_MAX_SYMBOLS; n++) {
      b->in.in_re[p][n] = (int8_t)re;
      b->in.in_im[p][n] = (int8_t)im;
    }
  }
}

static void bench_clock(bench_t *b, int psel, int penable, int pwrite, uint32_t addr,
                        uint32_t wdata, uint32_t strb)
{
  b->in.rst_n   = 1;
  b->in.psel    = psel;
  b->in.penable = penable;
  b->in.pwrite  = pwrite;
  b->in.paddr   = addr;
  b->in.pwdata  = wdata;
  b->in.pstrb   = strb;
  if (b->in.in_valid && b->entered_count < 4096) {
    b->entered[b->entered_count++] = b->clock;
  }
  wsc_model_step(b->model, &b->in, &b->out);
  b->clock++;
}

static void bench_idle(bench_t *b, int clocks)
{
  int i;

  for (i = 0; i < clocks; i++) {
    bench_clock(b, 0, 0, 0, 0, 0, 0);
  }
}

/* Setup then access; returns pslverr of the access phase */
static int bench_write(bench_t *b, uint32_t addr, uint32_t data, uint32_t strb)
{
  bench_clock(b, 1, 0, 1, addr, data, strb);
  bench_clock(b, 1, 1, 1, addr, data, strb);
  return b->out.pslverr;
}

static uint32_t bench_read(bench_t *b, uint32_t addr, int *err)
{
  bench_clock(b, 1, 0, 0, addr, 0, 0);
  bench_clock(b, 1, 1, 0, addr, 0, 0);
  if (err != NULL) {
    *err = b->out.pslverr;
  }
  return b->out.prdata;
}

/* =============================================================================
 * Arithmetic and tables
 * ============================================================================= */

static void test_arithmetic(void)
{
  CHECK_EQ("rnd(5,1)", wsc_rnd(5, 1), 3);
  CHECK_EQ("rnd(-5,1)", wsc_rnd(-5, 1), -2);
  CHECK_EQ("rnd(-3,1)", wsc_rnd(-3, 1), -1);
  CHECK_EQ("rnd(-2,2)", wsc_rnd(-2, 2), 0);
  CHECK_EQ("rnd(-3,2)", wsc_rnd(-3, 2), -1);
  CHECK_EQ("rnd(7,0)", wsc_rnd(7, 0), 7);
  CHECK_EQ("rnd(2047*1024,8)", wsc_rnd(2047 * 1024, 8), 8188);
  CHECK_EQ("sat(200,8)", wsc_sat(200, 8), 127);
  CHECK_EQ("sat(-128,8)", wsc_sat(-128, 8), -127);
  CHECK_EQ("sat(-127,8)", wsc_sat(-127, 8), -127);
  CHECK_EQ("sat(2048,12)", wsc_sat(2048, 12), 2047);
  CHECK_EQ("sat clamps -2^25", wsc_sat_clamps(-(1 << 25), 26), 1);
  CHECK_EQ("sat keeps 2^25-1", wsc_sat_clamps((1 << 25) - 1, 26), 0);
  CHECK_EQ("sign extend 0x800", wsc_sign_extend(0x800u, 12), -2048);
}

static void test_tables(void)
{
  wsc_cplx_t v;

  CHECK_EQ("cos_tab[0]", wsc_tab_cos(0), 2047);
  CHECK_EQ("cos_tab[128]", wsc_tab_cos(128), 1447);
  CHECK_EQ("cos_tab[512]", wsc_tab_cos(512), -2047);
  CHECK_EQ("sin_tab[256]", wsc_tab_sin(256), 2047);
  CHECK_EQ("sin_tab[768]", wsc_tab_sin(768), -2047);

  v = wsc_rotation_phasor(0);
  CHECK_EQ("rc[0]", v.re, 32767);
  v = wsc_rotation_phasor(256);
  CHECK_EQ("rc[256]", v.re, 0);
  CHECK_EQ("rs[256]", v.im, 32767);
  v = wsc_rotation_phasor(128);
  CHECK_EQ("rc[128]", v.re, 23170);

  v = wsc_bps_phasor(16);
  CHECK_EQ("bc[16]", v.re, 64);
  CHECK_EQ("bs[16]", v.im, 0);
  v = wsc_bps_phasor(0);
  CHECK_EQ("bc[0]", v.re, 45);
  CHECK_EQ("bs[0]", v.im, -45);
  v = wsc_bps_phasor(31);
  CHECK_EQ("bc[31]", v.re, 47);
  CHECK_EQ("bs[31]", v.im, 43);

  v = wsc_carrier_phasor(0);
  CHECK_EQ("rc7[0]", v.re, 2047);
  v = wsc_carrier_phasor(32);
  CHECK_EQ("rc7[32]", v.re, 0);
  CHECK_EQ("rs7[32]", v.im, 2047);
  v = wsc_carrier_phasor(16);
  CHECK_EQ("rc7[16]", v.re, 1447);

  /* Distances: QPSK level 11.31, 16-QAM 5.06 and 15.18, 64-QAM 2.47 ... 17.28 */
  CHECK_EQ("DT_qpsk(11)", wsc_bps_distance(WSC_FMT_QPSK, 11), 0);
  CHECK_EQ("DT_qpsk(0)", wsc_bps_distance(WSC_FMT_QPSK, 0), 128);
  CHECK_EQ("DT_qpsk(-127)", wsc_bps_distance(WSC_FMT_QPSK, -127), 255);
  CHECK_EQ("DT_16(10)", wsc_bps_distance(WSC_FMT_QAM16, 10), 24);
  CHECK_EQ("DT_16(0)", wsc_bps_distance(WSC_FMT_QAM16, 0), 26);
  CHECK_EQ("DT_64(0)", wsc_bps_distance(WSC_FMT_QAM64, 0), 6);
  CHECK_EQ("DT_64(30)", wsc_bps_distance(WSC_FMT_QAM64, 30), 162);
  CHECK_EQ("index_qpsk(0)", wsc_bps_level_index(WSC_FMT_QPSK, 0), 1);
  CHECK_EQ("index_qpsk(-1)", wsc_bps_level_index(WSC_FMT_QPSK, -1), 0);
  CHECK_EQ("index_16(10)", wsc_bps_level_index(WSC_FMT_QAM16, 10), 2);
  CHECK_EQ("index_16(11)", wsc_bps_level_index(WSC_FMT_QAM16, 11), 3);
  CHECK_EQ("index_64(100)", wsc_bps_level_index(WSC_FMT_QAM64, 100), 7);
  CHECK_EQ("index_64(-5)", wsc_bps_level_index(WSC_FMT_QAM64, -5), 2);
}

/* =============================================================================
 * Demapper labels
 * ============================================================================= */

static void test_demap(void)
{
  int lambda[3];
  int bits;

  bits = wsc_demap_metrics(WSC_FMT_QPSK, 91, lambda);
  CHECK_EQ("qpsk bits", bits, 1);
  CHECK_EQ("qpsk +A", lambda[0], 91);
  CHECK_EQ("qpsk llr +A", wsc_demap_llr(lambda[0], 32), 11);
  wsc_demap_metrics(WSC_FMT_QPSK, -91, lambda);
  CHECK_EQ("qpsk -A", lambda[0], -91);
  CHECK_EQ("qpsk llr -A", wsc_demap_llr(lambda[0], 32), -11);
  CHECK_EQ("llr saturates", wsc_demap_llr(-2000, 255), -15);

  bits = wsc_demap_metrics(WSC_FMT_QAM16, 40, lambda);
  CHECK_EQ("16 bits", bits, 2);
  CHECK_EQ("16 +A bit0", lambda[0], 40);
  CHECK_EQ("16 +A bit1", lambda[1], -40);
  wsc_demap_metrics(WSC_FMT_QAM16, -120, lambda);
  CHECK_EQ("16 -3A bit0", lambda[0], -160);
  CHECK_EQ("16 -3A bit1", lambda[1], 40);

  bits = wsc_demap_metrics(WSC_FMT_QAM64, 0, lambda);
  CHECK_EQ("64 bits", bits, 3);
  CHECK_EQ("64 y=0 bit0", lambda[0], 0);
  CHECK_EQ("64 y=0 bit1", lambda[1], -120);
  CHECK_EQ("64 y=0 bit2", lambda[2], 40);

  /* Label 101 at -5A: bit0 1, bit1 0, bit2 1 */
  wsc_demap_metrics(WSC_FMT_QAM64, -100, lambda);
  CHECK_EQ("64 -5A bit0 sign", lambda[0] < 0, 1);
  CHECK_EQ("64 -5A bit1 sign", lambda[1] > 0, 1);
  CHECK_EQ("64 -5A bit2 sign", lambda[2] < 0, 1);
}

/* =============================================================================
 * Blind error and gradient engine
 * ============================================================================= */

static void test_blind_error(void)
{
  int rings[WSC_RINGS_TOTAL] = {16384, 3277, 16384, 29491, 780, 4941, 11703, 20753, 28867, 38229};
  wsc_cplx_t x;
  wsc_cplx_t e;

  x.re = 128;
  x.im = 0;
  e = wsc_blind_error(WSC_FMT_QPSK, rings, x);
  CHECK_EQ("cma on ring", e.re, 0);
  x.re = 64;
  e = wsc_blind_error(WSC_FMT_QPSK, rings, x);
  CHECK_EQ("cma inside ring", e.re, 48);
  x.re = 0;
  x.im = -64;
  e = wsc_blind_error(WSC_FMT_QPSK, rings, x);
  CHECK_EQ("cma inside ring im", e.im, -48);
  x.re = 100;
  x.im = 0;
  e = wsc_blind_error(WSC_FMT_QAM16, rings, x);
  CHECK_EQ("16-QAM middle ring", e.re, 39);

  /* Tie between rings 0 and 1 takes ring 0 */
  rings[1] = 100;
  rings[2] = 300;
  rings[3] = 1000;
  x.re = 0;
  x.im = 0;
  e = wsc_blind_error(WSC_FMT_QAM16, rings, x);
  CHECK_EQ("zero symbol", e.re, 0);
}

static void adapt_idle_inputs(wsc_adapt_in_t *in, int symbols)
{
  memset(in, 0, sizeof(*in));
  in->rst_n = 1;
  wsc_cfg_reset(&in->cfg, symbols);
  in->cfg.format = WSC_FMT_QPSK;
  in->cfg.mu_cma = 10;
  in->cfg.leak   = 0;
  in->adapt      = 1;
}

static void test_gradient(void)
{
  wsc_adapt_t *stage = wsc_adapt_new(16, 11);
  wsc_adapt_in_t in;
  wsc_adapt_out_t out;
  int clock;
  wsc_cplx_t acc;

  if (stage == NULL) {
    CHECK_EQ("adapt stage", 0, 1);
    return;
  }

  /* R at clock 5 - BUTTERFLY_LAT, X of the same block at clock 5, update at
   * the end of 17 */
  for (clock = 5 - WSC_BUTTERFLY_LAT; clock < 22; clock++) {
    adapt_idle_inputs(&in, 16);
    if (clock == 5 - WSC_BUTTERFLY_LAT) {
      in.r_valid     = 1;
      in.r[0][1].re  = 10;
    }
    if (clock == 5) {
      in.x_valid         = 1;
      in.x_tag.format    = WSC_FMT_QPSK;
      in.x[0][0].re      = 64;
      in.x[1][0].re      = 128;
    }
    wsc_adapt_step(stage, &in, &out);
    if (clock == 0) {
      CHECK_EQ("reset slot 1", out.sel_slot[1], 4);
      CHECK_EQ("reset slot 3", out.sel_slot[3], 12);
    }
    if (clock == 6) {
      CHECK_EQ("slot stepped", out.sel_slot[1], 5);
    }
    acc = wsc_adapt_acc(stage, 0, 0, 0);
    if (clock == 16) {
      CHECK_EQ("acc before update", acc.re, 0);
    }
    if (clock == 17) {
      CHECK_EQ("acc after update", acc.re, 1920);
      CHECK_EQ("acc im after update", acc.im, 0);
      CHECK_EQ("no saturation", out.acc_sat, 0);
    }
    if (clock == 18) {
      CHECK_EQ("coef_load one clock early", out.coef_load, 0);
    }
    if (clock == 19) {
      CHECK_EQ("coef_load at u+2", out.coef_load, 1);
      CHECK_EQ("coef centre", out.coef[0][0][5].re, 1024);
      CHECK_EQ("coef tap 0", out.coef[0][0][0].re, 0);
    }
    if (clock == 20) {
      CHECK_EQ("coef_load single", out.coef_load, 0);
    }
  }

  /* Stale epoch is discarded */
  for (clock = 5 - WSC_BUTTERFLY_LAT; clock < 18; clock++) {
    adapt_idle_inputs(&in, 16);
    if (clock == 5 - WSC_BUTTERFLY_LAT) {
      in.r_valid    = 1;
      in.r[0][1].re = 10;
    }
    if (clock == 5) {
      in.x_valid      = 1;
      in.x_tag.epoch  = 1;
      in.x[0][0].re   = 64;
      in.x[1][0].re   = 128;
    }
    wsc_adapt_step(stage, &in, &out);
  }
  acc = wsc_adapt_acc(stage, 0, 0, 0);
  CHECK_EQ("stale epoch ignored", acc.re, 1920);

  /* Load with a pending re-initialization: load wins, one cancel */
  adapt_idle_inputs(&in, 16);
  in.op_load          = 1;
  in.op_reinit        = 1;
  in.stage[0][0][5].re = -2048;
  in.stage[1][1][5].re = 1024;
  wsc_adapt_step(stage, &in, &out);
  CHECK_EQ("load ack", out.op_ack, WSC_OP_LOAD);
  CHECK_EQ("load cancels", out.op_cancel, 1);
  CHECK_EQ("epoch before load", out.acc_epoch, 0);
  acc = wsc_adapt_acc(stage, 0, 0, 5);
  CHECK_EQ("load -2048 as -2047", acc.re, -2047 * 16384);
  adapt_idle_inputs(&in, 16);
  wsc_adapt_step(stage, &in, &out);
  CHECK_EQ("epoch after load", out.acc_epoch, 1);

  /* Re-initialization from row 0 */
  adapt_idle_inputs(&in, 16);
  in.op_reinit = 1;
  wsc_adapt_step(stage, &in, &out);
  CHECK_EQ("reinit ack", out.op_ack, WSC_OP_REINIT);
  acc = wsc_adapt_acc(stage, 1, 1, 5);
  CHECK_EQ("reinit acc11", acc.re, -2047 * 16384);
  acc = wsc_adapt_acc(stage, 1, 0, 5);
  CHECK_EQ("reinit acc10", acc.re, 0);

  /* Rotation by a quarter turn */
  adapt_idle_inputs(&in, 16);
  in.op_rotate = 1;
  in.rot_angle = 256;
  wsc_adapt_step(stage, &in, &out);
  CHECK_EQ("rotate ack", out.op_ack, WSC_OP_ROTATE);
  acc = wsc_adapt_acc(stage, 0, 0, 5);
  CHECK_EQ("rotate no write in its clock", acc.re, -2047 * 16384);
  for (clock = 0; clock < 11 + 3; clock++) {
    adapt_idle_inputs(&in, 16);
    wsc_adapt_step(stage, &in, &out);
  }
  acc = wsc_adapt_acc(stage, 0, 0, 5);
  CHECK_EQ("rotate row 0 re", acc.re, 0);
  CHECK_EQ("rotate row 0 im", acc.im, -33537024);
  acc = wsc_adapt_acc(stage, 1, 1, 5);
  CHECK_EQ("rotate row 1 im", acc.im, 33537025);

  /* Slots reload from the committed PATTERN instead of stepping */
  adapt_idle_inputs(&in, 16);
  in.cfg_commit = 1;
  in.x_valid    = 1;
  in.cfg.slot[0] = 1;
  in.cfg.slot[1] = 2;
  in.cfg.slot[2] = 3;
  in.cfg.slot[3] = 15;
  wsc_adapt_step(stage, &in, &out);
  adapt_idle_inputs(&in, 16);
  wsc_adapt_step(stage, &in, &out);
  CHECK_EQ("slot reload 0", out.sel_slot[0], 1);
  CHECK_EQ("slot reload 3", out.sel_slot[3], 15);

  wsc_adapt_free(stage);
}

/* Stage with a loaded set: acc_00[t] = (16(t + 1), 0) and acc_11 the
 * identity, epoch 1 from clock 1, coefficients settled by clock 5 */
static wsc_adapt_t *rotation_stage(void)
{
  wsc_adapt_t *stage = wsc_adapt_new(16, 11);
  wsc_adapt_in_t in;
  wsc_adapt_out_t out;
  int clock;
  int t;

  if (stage == NULL) {
    return NULL;
  }
  for (clock = 0; clock < 5; clock++) {
    adapt_idle_inputs(&in, 16);
    if (clock == 0) {
      in.op_load = 1;
      for (t = 0; t < 11; t++) {
        in.stage[0][0][t].re = 16 * (t + 1);
      }
      in.stage[1][1][5].re = 1024;
    }
    wsc_adapt_step(stage, &in, &out);
  }
  return stage;
}

/* Block with a known increment of (1920, 0) on acc_00[0]: R at clock r_at,
 * X at clock r_at + 5 */
static void rotation_block(wsc_adapt_in_t *in, int clock, int r_at, int epoch)
{
  if (clock == r_at) {
    in->r_valid    = 1;
    in->r[0][1].re = 10;
  }
  if (clock == r_at + WSC_BUTTERFLY_LAT) {
    in->x_valid      = 1;
    in->x_tag.format = WSC_FMT_QPSK;
    in->x_tag.epoch  = epoch;
    in->x[0][0].re   = 64;
    in->x[1][0].re   = 128;
  }
}

static void test_rotation_timing(void)
{
  const int u    = 8;
  const int taps = 11;
  wsc_adapt_t *stage;
  wsc_adapt_in_t in;
  wsc_adapt_out_t out;
  wsc_cplx_t acc;
  int clock;

  /* Reinit request during a rotation, and an update due in its last clock */
  stage = rotation_stage();
  if (stage == NULL) {
    CHECK_EQ("rotation stage", 0, 1);
    return;
  }
  for (clock = 5; clock <= u + taps + 8; clock++) {
    adapt_idle_inputs(&in, 16);
    rotation_block(&in, clock, u + taps + 4 - WSC_GRAD_WRITE_BLIND - WSC_BUTTERFLY_LAT, 2);
    if (clock == u) {
      in.op_rotate = 1;
      in.rot_angle = 256;
    }
    if (clock >= u + 2 && clock <= u + taps + 5) {
      in.op_reinit = 1;
    }
    wsc_adapt_step(stage, &in, &out);
    acc = wsc_adapt_acc(stage, 0, 0, 0);
    if (clock == u) {
      CHECK_EQ("rotation ack", out.op_ack, WSC_OP_ROTATE);
      CHECK_EQ("rotation epoch held at u", out.acc_epoch, 1);
      CHECK_EQ("rotation no write at u", acc.re, 16 * 16384);
    }
    if (clock == u + 1) {
      CHECK_EQ("rotation epoch at u+1", out.acc_epoch, 2);
    }
    if (clock > u && clock <= u + taps + 4) {
      CHECK_EQ("reinit waits during rotation", out.op_ack, WSC_OP_NONE);
      CHECK_EQ("no cancel during rotation", out.op_cancel, 0);
    }
    if (clock > u && clock <= u + taps + 5) {
      CHECK_EQ("coef_load low during rotation", out.coef_load, 0);
      CHECK_EQ("coef epoch old during rotation", out.coef_epoch, 1);
      CHECK_EQ("coef old during rotation", out.coef[0][0][0].re, 16);
      CHECK_EQ("coef old during rotation im", out.coef[0][0][0].im, 0);
      CHECK_EQ("coef old last tap", out.coef[0][0][taps - 1].re, 176);
    }
    if (clock == u + 4) {
      CHECK_EQ("tap 0 unwritten at u+4", acc.re, 16 * 16384);
    }
    if (clock == u + 5) {
      CHECK_EQ("tap 0 written at u+5 re", acc.re, 0);
      CHECK_EQ("tap 0 written at u+5 im", acc.im, 262136);
      CHECK_EQ("tap 1 unwritten at u+5", wsc_adapt_acc(stage, 0, 0, 1).re, 32 * 16384);
    }
    if (clock == u + taps + 3) {
      CHECK_EQ("last tap unwritten at u+T+3", wsc_adapt_acc(stage, 0, 0, taps - 1).re,
               176 * 16384);
    }
    if (clock == u + taps + 4) {
      CHECK_EQ("last tap written at u+T+4", wsc_adapt_acc(stage, 0, 0, taps - 1).im,
               11 * 262136);
      CHECK_EQ("update dropped in last rotation clock", acc.re, 0);
      CHECK_EQ("update dropped im", acc.im, 262136);
      CHECK_EQ("row 1 rotated", wsc_adapt_acc(stage, 1, 1, 5).im, -16776704);
    }
    if (clock == u + taps + 5) {
      CHECK_EQ("reinit applied after rotation", out.op_ack, WSC_OP_REINIT);
    }
    if (clock == u + taps + 6) {
      CHECK_EQ("rotated set strobed", out.coef_load, 1);
      CHECK_EQ("rotated set epoch", out.coef_epoch, 2);
      CHECK_EQ("rotated coef re", out.coef[0][0][0].re, 0);
      CHECK_EQ("rotated coef im", out.coef[0][0][0].im, 16);
      CHECK_EQ("rotated coef row 1", out.coef[1][1][5].im, -1024);
      CHECK_EQ("no op after reinit", out.op_ack, WSC_OP_NONE);
    }
    if (clock == u + taps + 7) {
      CHECK_EQ("reinit set strobed", out.coef_load, 1);
      CHECK_EQ("reinit set epoch", out.coef_epoch, 3);
    }
  }
  wsc_adapt_free(stage);

  /* Updates resume in the first clock after the rotation */
  stage = rotation_stage();
  if (stage == NULL) {
    CHECK_EQ("rotation stage", 0, 1);
    return;
  }
  for (clock = 5; clock <= u + taps + 5; clock++) {
    adapt_idle_inputs(&in, 16);
    rotation_block(&in, clock, u + taps + 5 - WSC_GRAD_WRITE_BLIND - WSC_BUTTERFLY_LAT, 2);
    if (clock == u) {
      in.op_rotate = 1;
      in.rot_angle = 256;
    }
    wsc_adapt_step(stage, &in, &out);
  }
  acc = wsc_adapt_acc(stage, 0, 0, 0);
  CHECK_EQ("update after rotation re", acc.re, 1920);
  CHECK_EQ("update after rotation im", acc.im, 262136);
  wsc_adapt_free(stage);

  /* Load in the middle of a rotation, with a reinit request pending */
  stage = rotation_stage();
  if (stage == NULL) {
    CHECK_EQ("rotation stage", 0, 1);
    return;
  }
  for (clock = 5; clock <= u + taps + 8; clock++) {
    adapt_idle_inputs(&in, 16);
    if (clock == u) {
      in.op_rotate = 1;
      in.rot_angle = 256;
    }
    if (clock >= u + 2 && clock <= u + 6) {
      in.op_reinit = 1;
    }
    if (clock == u + 6) {
      in.op_load           = 1;
      in.stage[0][0][5].re = 512;
    }
    wsc_adapt_step(stage, &in, &out);
    acc = wsc_adapt_acc(stage, 0, 0, 0);
    if (clock == u + 5) {
      CHECK_EQ("tap 0 rotated before load", acc.im, 262136);
      CHECK_EQ("tap 1 unrotated before load", wsc_adapt_acc(stage, 0, 0, 1).re, 32 * 16384);
      CHECK_EQ("reinit waits before load", out.op_ack, WSC_OP_NONE);
    }
    if (clock == u + 6) {
      CHECK_EQ("load applied during rotation", out.op_ack, WSC_OP_LOAD);
      CHECK_EQ("load cancels the reinit", out.op_cancel, 1);
      CHECK_EQ("load overwrites tap 0", acc.im, 0);
      CHECK_EQ("load centre", wsc_adapt_acc(stage, 0, 0, 5).re, 512 * 16384);
    }
    if (clock == u + 7) {
      CHECK_EQ("epoch after abandoned rotation", out.acc_epoch, 3);
      CHECK_EQ("coef still old after load clock", out.coef_load, 0);
      CHECK_EQ("coef epoch still old", out.coef_epoch, 1);
      CHECK_EQ("coef tap 0 still old", out.coef[0][0][0].re, 16);
    }
    if (clock == u + 8) {
      CHECK_EQ("loaded set strobed", out.coef_load, 1);
      CHECK_EQ("loaded set epoch", out.coef_epoch, 3);
      CHECK_EQ("loaded centre coef", out.coef[0][0][5].re, 512);
      CHECK_EQ("loaded tap 0 coef", out.coef[0][0][0].im, 0);
    }
    if (clock > u + 8) {
      CHECK_EQ("no strobe from abandoned rotation", out.coef_load, 0);
      CHECK_EQ("no op after abandoned rotation", out.op_ack, WSC_OP_NONE);
    }
  }
  acc = wsc_adapt_acc(stage, 0, 0, taps - 1);
  CHECK_EQ("abandoned rotation leaves last tap re", acc.re, 0);
  CHECK_EQ("abandoned rotation leaves last tap im", acc.im, 0);
  acc = wsc_adapt_acc(stage, 1, 1, 5);
  CHECK_EQ("abandoned rotation leaves row 1", acc.re, 0);
  wsc_adapt_free(stage);
}

/* =============================================================================
 * Butterfly
 * ============================================================================= */

static wsc_delay_t delay_of(int op, int unknown, int s0, int s1)
{
  wsc_delay_t d;

  d.op       = op;
  d.unknown  = unknown;
  d.shift[0] = s0;
  d.shift[1] = s1;
  return d;
}

static void test_delay_reports(void)
{
  wsc_butterfly_t *unit = wsc_butterfly_new(4, 7);
  wsc_butterfly_in_t in;
  wsc_butterfly_out_t out;
  wsc_delay_t m;
  int clock;

  m = wsc_delay_merge(delay_of(1, 0, 1, -1), delay_of(1, 0, 0, 0));
  CHECK_EQ("shift then rotation keeps the shift", m.shift[0] * 100 + m.shift[1], 99);
  CHECK_EQ("shift then rotation is known", m.unknown, 0);
  m = wsc_delay_merge(delay_of(1, 0, 15, 0), delay_of(1, 0, 1, 0));
  CHECK_EQ("sum past 15 is unknown", m.unknown, 1);
  CHECK_EQ("unknown carries no shift", m.shift[0], 0);
  m = wsc_delay_merge(delay_of(1, 0, -15, 0), delay_of(1, 0, -1, 0));
  CHECK_EQ("sum of -16 is known", m.unknown * 100 + m.shift[0], -16);
  m = wsc_delay_merge(delay_of(0, 0, 0, 0), delay_of(0, 0, 0, 0));
  CHECK_EQ("empty merge", m.op, 0);

  /* Two sets taken in a gap reach the next valid block merged, and the
   * block after it carries nothing */
  if (unit == NULL) {
    CHECK_EQ("butterfly unit", 0, 1);
    return;
  }
  for (clock = 0; clock < 20; clock++) {
    memset(&in, 0, sizeof(in));
    in.rst_n = 1;
    in.coef[0][0][3].re = 1024;
    in.coef[1][1][3].re = 1024;
    if (clock == 2) {
      in.coef_load  = 1;
      in.coef_epoch = 1;
      in.coef_delay = delay_of(1, 0, 1, 0);
    }
    if (clock == 4) {
      in.coef_load  = 1;
      in.coef_epoch = 2;
      in.coef_delay = delay_of(1, 0, 0, 0);
    }
    in.r_valid = clock == 6 || clock == 7;
    wsc_butterfly_step(unit, &in, &out);
    if (clock == 12) {
      CHECK_EQ("block after the gap valid", out.x_valid, 1);
      CHECK_EQ("block after the gap carries the shift", out.x_tag.delay.shift[0], 1);
      CHECK_EQ("block after the gap has op", out.x_tag.delay.op, 1);
      CHECK_EQ("block after the gap has epoch 2", out.x_tag.epoch, 2);
    }
    if (clock == 13) {
      CHECK_EQ("next block carries no op", out.x_tag.delay.op, 0);
    }
  }
  wsc_butterfly_free(unit);
}

static void test_butterfly(void)
{
  wsc_butterfly_t *unit = wsc_butterfly_new(16, 11);
  wsc_butterfly_in_t in;
  wsc_butterfly_out_t out;
  int clock;
  int k;
  int ok = 1;

  if (unit == NULL) {
    CHECK_EQ("butterfly unit", 0, 1);
    return;
  }
  for (clock = 0; clock < 9; clock++) {
    memset(&in, 0, sizeof(in));
    in.rst_n = 1;
    if (clock < 2) {
      int n;
      in.r_valid = 1;
      for (n = 0; n < 32; n++) {
        in.r[0][n].re = clock * 32 + n - 40;
        in.r[0][n].im = -n;
        in.r[1][n].re = 127;
      }
    }
    wsc_butterfly_step(unit, &in, &out);
    if (clock == 5 || clock == 8) {
      CHECK_EQ("x invalid", out.x_valid, 0);
    }
    if (clock == 6) {
      CHECK_EQ("x of block 0 valid", out.x_valid, 1);
      CHECK_EQ("x[0][0] history zero", out.x[0][0].re, 0);
      CHECK_EQ("x[0][2]", out.x[0][2].re, 4 * (0 - 40));
      CHECK_EQ("x[1][5] full scale", out.x[1][5].re, 508);
      CHECK_EQ("xsat clear", out.xsat, 0);
    }
    if (clock == 7) {
      for (k = 0; k < 16; k++) {
        int j      = 2 * k - 4;
        int sample = j < 0 ? j + 32 : 32 + j;
        ok &= out.x[0][k].re == 4 * (sample - 40);
        ok &= out.x[0][k].im == 4 * -(j < 0 ? j + 32 : j);
      }
      CHECK_EQ("identity passes samples x4 two symbols late", ok, 1);
    }
  }
  wsc_butterfly_free(unit);
}

/* =============================================================================
 * Slice: latency, hand-computed output, frames and commits
 * ============================================================================= */

static void test_latency_and_zero_block(int symbols, int taps, int latency)
{
  bench_t b;
  long first_out = -1;
  int blocks_out = 0;
  int last_idle  = 0;
  int i;
  int mismatches = 0;

  bench_open(&b, symbols, taps);
  CHECK_EQ("latency constant", wsc_model_latency(b.model), latency);

  /* Gaps in a fixed pattern */
  for (i = 0; i < 300; i++) {
    int valid = (i % 7) != 3 && (i % 11) != 5;
    bench_block(&b, valid && i < 250, 0, 0);
    bench_clock(&b, 0, 0, 0, 0, 0, 0);
    if (b.out.out_valid) {
      long want = b.entered[blocks_out] + latency;
      if (b.clock - 1 != want) {
        mismatches++;
      }
      if (first_out < 0) {
        first_out = b.clock - 1;
        CHECK_EQ("first block frame start", b.out.frame_start, 1);
        CHECK_EQ("first block format", b.out.format[0], WSC_FMT_QAM16);
        CHECK_EQ("zero block hard", b.out.hard[0][0], 0xA);
        CHECK_EQ("zero block llr lane 0", b.out.llr[0][0][0], 0);
        CHECK_EQ("zero block llr lane 1", b.out.llr[1][symbols - 1][1], -10);
        CHECK_EQ("zero block llr lane 3", b.out.llr[0][1][3], -10);
        CHECK_EQ("zero block llr lane 4", b.out.llr[0][1][4], 0);
      } else if (blocks_out == 2048 / symbols) {
        CHECK_EQ("second frame start", b.out.frame_start, 1);
      } else if (blocks_out == 1) {
        CHECK_EQ("no frame start", b.out.frame_start, 0);
      }
      blocks_out++;
    } else {
      CHECK_EQ("idle output hard", b.out.hard[0][0], 0);
      last_idle = 1;
    }
  }
  CHECK_EQ("latency of every block", mismatches, 0);
  CHECK_EQ("blocks out", blocks_out, b.entered_count);
  CHECK_EQ("first output clock", first_out, latency);
  CHECK_EQ("idle seen", last_idle, 1);
  wsc_model_free(b.model);
}

static void test_registers(void)
{
  bench_t b;
  int err;
  uint32_t v;

  bench_open(&b, 16, 11);

  /* Reset outputs */
  memset(&b.in, 0, sizeof(b.in));
  wsc_model_step(b.model, &b.in, &b.out);
  CHECK_EQ("pready in reset", b.out.pready, 0);

  v = bench_read(&b, WSC_REG_ID, &err);
  CHECK_EQ("ID", v, 0x57534350u);
  CHECK_EQ("pready", b.out.pready, 1);
  v = bench_read(&b, WSC_REG_BUILD, &err);
  CHECK_EQ("BUILD", v, 16u | (11u << 8) | (34u << 16) | (3u << 24));
  v = bench_read(&b, WSC_REG_CTRL, &err);
  CHECK_EQ("CTRL reset", v, 6);
  v = bench_read(&b, WSC_REG_PATTERN, &err);
  CHECK_EQ("PATTERN reset", v, 0x1C840u);
  v = bench_read(&b, WSC_REG_RING64_C + WSC_ACTIVE_OFFSET, &err);
  CHECK_EQ("RING64_C active", v, 28867u | (38229u << 16));
  v = bench_read(&b, WSC_REG_COEF_STAGE + 4 * 5, &err);
  CHECK_EQ("stage identity M00", v, 1024);
  v = bench_read(&b, WSC_REG_COEF_STAGE + 4 * 38, &err);
  CHECK_EQ("stage identity M11", v, 1024);
  v = bench_read(&b, WSC_REG_COEF_STAGE + 4 * 44, &err);
  CHECK_EQ("stage beyond 4T unmapped", err, 1);
  CHECK_EQ("failed read data", v, 0);
  v = bench_read(&b, WSC_REG_STATUS, &err);
  CHECK_EQ("STATUS after reset", v, ((uint32_t)WSC_SEQ_CMA << 12) | (1u << 16));

  /* Errors */
  CHECK_EQ("unaligned", bench_write(&b, 0x042, 0, 0xF), 1);
  CHECK_EQ("unmapped", bench_write(&b, 0x0EC, 0, 0xF), 1);
  CHECK_EQ("read-only", bench_write(&b, WSC_REG_ID, 0, 0xF), 1);
  CHECK_EQ("active copy read-only", bench_write(&b, 0x140, 0, 0xF), 1);
  CHECK_EQ("format 3", bench_write(&b, WSC_REG_FORMAT, 3, 0xF), 1);
  CHECK_EQ("gain shift 13", bench_write(&b, WSC_REG_ADAPT, 13, 0xF), 1);
  CHECK_EQ("half 5", bench_write(&b, WSC_REG_BPS, 5, 0xF), 1);
  CHECK_EQ("format 3 unstrobed", bench_write(&b, WSC_REG_FORMAT, 3, 0xE), 0);
  v = bench_read(&b, WSC_REG_FORMAT, &err);
  CHECK_EQ("format kept", v, 1);

  /* Byte strobes */
  CHECK_EQ("strobed write", bench_write(&b, WSC_REG_LLR_SCALE, 0x7755, 0x2), 0);
  v = bench_read(&b, WSC_REG_LLR_SCALE, &err);
  CHECK_EQ("strobed byte only", v, 0x7720);
  CHECK_EQ("staging write", bench_write(&b, WSC_REG_COEF_STAGE, 0xFFFFFFFFu, 0xF), 0);
  v = bench_read(&b, WSC_REG_COEF_STAGE, &err);
  CHECK_EQ("staging fields", v, 0x0FFF0FFFu);

  wsc_model_free(b.model);
}

static void test_commit(void)
{
  bench_t b;
  int err;
  uint32_t v;
  long out_index = 0;
  int first_qam64 = -1;
  int i;

  bench_open(&b, 16, 11);

  /* Commit pending before block 0 applies at block 0 */
  CHECK_EQ("shadow QPSK", bench_write(&b, WSC_REG_FORMAT, 0, 0xF), 0);
  CHECK_EQ("commit request", bench_write(&b, WSC_REG_COMMIT, 1, 0x1), 0);
  v = bench_read(&b, WSC_REG_COMMIT, &err);
  CHECK_EQ("commit pending", v & 1u, 1);
  v = bench_read(&b, WSC_REG_FORMAT + WSC_ACTIVE_OFFSET, &err);
  CHECK_EQ("active before boundary", v, 1);

  bench_block(&b, 1, 0, 0);
  bench_clock(&b, 0, 0, 0, 0, 0, 0);
  bench_block(&b, 0, 0, 0);
  v = bench_read(&b, WSC_REG_FORMAT + WSC_ACTIVE_OFFSET, &err);
  CHECK_EQ("active after boundary", v, 0);
  v = bench_read(&b, WSC_REG_CNT_RSAT + 8, &err);
  CHECK_EQ("CNT_COMMIT", v, 1);
  v = bench_read(&b, WSC_REG_FRAME, &err);
  CHECK_EQ("FRAME after block 0", v, 1u << 16);

  /* Target frame 2 while blocks flow; every block valid from here */
  CHECK_EQ("shadow 64-QAM", bench_write(&b, WSC_REG_FORMAT, 2, 0xF), 0);
  bench_block(&b, 1, 0, 0);
  CHECK_EQ("commit at frame", bench_write(&b, WSC_REG_COMMIT, 1u | 2u | (2u << 16), 0xF), 0);
  for (i = 0; i < 400; i++) {
    bench_clock(&b, 0, 0, 0, 0, 0, 0);
    if (b.out.out_valid) {
      if (b.out.format[0] == WSC_FMT_QAM64 && first_qam64 < 0) {
        first_qam64 = (int)out_index;
        CHECK_EQ("format change at frame start", b.out.frame_start, 1);
      }
      if (first_qam64 < 0) {
        CHECK_EQ("QPSK before change", b.out.format[0], WSC_FMT_QPSK);
      }
      out_index++;
    }
  }
  CHECK_EQ("64-QAM from block 256", first_qam64, 256);
  bench_block(&b, 0, 0, 0);
  v = bench_read(&b, WSC_REG_STATUS, &err);
  CHECK_EQ("STATUS format", (v >> 16) & 3u, 2);
  CHECK_EQ("STATUS commit pending clear", (v >> 2) & 1u, 0);
  v = bench_read(&b, WSC_REG_EVENT, &err);
  CHECK_EQ("EVENT commit", (v >> WSC_EV_COMMIT) & 1u, 1);
  CHECK_EQ("EVENT seq", (v >> WSC_EV_SEQ) & 1u, 1);

  wsc_model_free(b.model);
}

/* =============================================================================
 * Slice: coefficient load timing, AGC, loss of signal, soft reset
 * ============================================================================= */

static void test_load_timing(void)
{
  bench_t b;
  int err;
  uint32_t v;

  bench_open(&b, 16, 11);
  CHECK_EQ("stage word", bench_write(&b, WSC_REG_COEF_STAGE + 4 * 5, 512, 0xF), 0);

  /* Write in clock w; after stepping w the state is that of w + 1 */
  bench_write(&b, WSC_REG_COEF_CMD, 1, 0x1);
  v = wsc_model_read(b.model, WSC_REG_COEF_CMD, &err);
  CHECK_EQ("load pending at w+1", v & 1u, 1);
  bench_idle(&b, 1);
  CHECK_EQ("epoch at w+2", wsc_model_acc_epoch(b.model), 1);
  CHECK_EQ("acc loaded", wsc_model_acc_re(b.model, 5), 512 * 16384);
  CHECK_EQ("bank old at w+2", wsc_model_coef_word(b.model, 5), 1024);
  bench_idle(&b, 1);
  CHECK_EQ("bank old at w+3", wsc_model_coef_word(b.model, 5), 1024);
  bench_idle(&b, 1);
  CHECK_EQ("bank new at w+4", wsc_model_coef_word(b.model, 5), 512);
  CHECK_EQ("bank epoch at w+4", wsc_model_bank_epoch(b.model), 1);
  v = bench_read(&b, WSC_REG_CNT_RSAT + 12, &err);
  CHECK_EQ("CNT_LOAD", v, 1);

  /* Snapshot */
  bench_write(&b, WSC_REG_COEF_CMD, 2, 0x1);
  v = bench_read(&b, WSC_REG_COEF_SNAP + 4 * 5, &err);
  CHECK_EQ("snapshot word", v, 512);
  v = bench_read(&b, WSC_REG_COEF_CMD, &err);
  CHECK_EQ("snapshot epoch", (v >> 8) & 15u, 1);
  wsc_model_free(b.model);
}

static void test_agc(void)
{
  bench_t b;
  int err;
  uint32_t v;
  int i;

  bench_open(&b, 16, 11);

  /* Eight blocks of |x|^2 = 256 close one window of 2^3 blocks */
  bench_block(&b, 1, 16, 0);
  for (i = 0; i < 8; i++) {
    bench_clock(&b, 0, 0, 0, 0, 0, 0);
  }
  bench_block(&b, 0, 0, 0);

  /* Last block entered at clock 7: written at the end of clock 20 */
  bench_idle(&b, 12);
  CHECK_EQ("clock before update", b.clock, 20);
  CHECK_EQ("gain held at 20", wsc_model_agc_gain(b.model, 0), 256);
  bench_idle(&b, 1);
  CHECK_EQ("gain held at 21", wsc_model_agc_gain(b.model, 0), 259);
  v = bench_read(&b, WSC_REG_AGC_GAIN, &err);
  CHECK_EQ("AGC_GAIN", v, 259u | (259u << 16));
  wsc_model_free(b.model);
}

static void test_los(void)
{
  bench_t b;
  int err;
  uint32_t v;
  int i;

  bench_open(&b, 16, 11);

  /* Low blocks from clock 0 on; the second raises fast loss at clock 5 */
  bench_block(&b, 1, 0, 0);
  bench_clock(&b, 0, 0, 0, 0, 0, 0);
  bench_clock(&b, 0, 0, 0, 0, 0, 0);
  bench_idle(&b, 2);
  CHECK_EQ("fast loss at 4", wsc_model_fast_loss(b.model), 0);
  bench_idle(&b, 1);
  CHECK_EQ("fast loss at 5", wsc_model_fast_loss(b.model), 1);

  /* Debounce of 256 clocks: declared at the end of clock 259 */
  while (b.clock < 259) {
    bench_clock(&b, 0, 0, 0, 0, 0, 0);
  }
  CHECK_EQ("LOS at 259", wsc_model_los(b.model), 0);
  bench_clock(&b, 0, 0, 0, 0, 0, 0);
  CHECK_EQ("LOS at 260", wsc_model_los(b.model), 1);
  v = wsc_model_read(b.model, WSC_REG_EVENT, &err);
  CHECK_EQ("LOS_SET one clock after LOS", v & 0x40u, 0u);
  bench_clock(&b, 0, 0, 0, 0, 0, 0);
  v = wsc_model_read(b.model, WSC_REG_EVENT, &err);
  CHECK_EQ("LOS events", v & 0x60u, 0x60u);

  /* 64 good blocks end LOS */
  bench_block(&b, 1, 100, 0);
  for (i = 0; i < 63; i++) {
    bench_clock(&b, 0, 0, 0, 0, 0, 0);
  }
  bench_block(&b, 0, 0, 0);
  bench_idle(&b, 3);
  CHECK_EQ("LOS after 63 good", wsc_model_los(b.model), 1);
  bench_block(&b, 1, 100, 0);
  bench_clock(&b, 0, 0, 0, 0, 0, 0);
  bench_block(&b, 0, 0, 0);
  bench_idle(&b, 3);
  CHECK_EQ("LOS after 64 good", wsc_model_los(b.model), 0);
  CHECK_EQ("fast loss after resume", wsc_model_fast_loss(b.model), 0);
  wsc_model_free(b.model);
}

/* SEQ_INIT entered as loss of signal is declared: one load, then SEQ_BLIND
 * at the end of the first clock without LOS */
static void test_seq_init_los(void)
{
  bench_t b;
  int err;
  uint32_t v;
  uint32_t losses;
  int i;

  bench_open(&b, 16, 11);

  /* Gap limit 1, debounce 0, resume after one good block */
  bench_write(&b, WSC_REG_GAP_LIMIT, 1, 0xF);
  bench_write(&b, WSC_REG_LOS_TIME, 0u | (1u << 16), 0xF);
  bench_write(&b, WSC_REG_COMMIT, 1, 0x1);
  bench_block(&b, 1, 20, 20);
  bench_idle(&b, 1);
  bench_block(&b, 0, 0, 0);
  bench_idle(&b, 10);
  v = wsc_model_read(b.model, WSC_REG_GAP_LIMIT + WSC_ACTIVE_OFFSET, &err);
  CHECK_EQ("gap limit committed", v, 1);

  /* Soft reset with INIT_STAGED, then release in clock w. The detector is
   * held in reset, so the gap limit of 1 raises no event meanwhile. */
  losses = wsc_model_read(b.model, WSC_REG_CNT_RSAT + 20, &err);
  CHECK_EQ("fast loss counted before soft reset", losses, 1);
  bench_write(&b, WSC_REG_CTRL, 0xF, 0x1);
  bench_idle(&b, 6);
  bench_write(&b, WSC_REG_CTRL, 0xE, 0x1);
  v = wsc_model_read(b.model, WSC_REG_CNT_RSAT + 20, &err);
  CHECK_EQ("no fast loss during soft reset", v, losses);
  v = wsc_model_read(b.model, WSC_REG_CNT_RSAT + 24, &err);
  CHECK_EQ("no LOS during soft reset", v, 1);
  CHECK_EQ("idle at w+1", wsc_model_seq_state(b.model), WSC_SEQ_IDLE);
  CHECK_EQ("no LOS at w+1", wsc_model_los(b.model), 0);
  bench_idle(&b, 1);
  CHECK_EQ("init at w+2", wsc_model_seq_state(b.model), WSC_SEQ_INIT);
  CHECK_EQ("LOS at w+2", wsc_model_los(b.model), 1);
  v = wsc_model_read(b.model, WSC_REG_COEF_CMD, &err);
  CHECK_EQ("init load pending at w+2", v & 1u, 1);
  bench_idle(&b, 1);
  v = wsc_model_read(b.model, WSC_REG_CNT_RSAT + 12, &err);
  CHECK_EQ("init load applied under LOS", v, 1);
  v = wsc_model_read(b.model, WSC_REG_CNT_RSAT + 20, &err);
  CHECK_EQ("fast loss after soft reset counted at w+3", v, losses + 1);
  CHECK_EQ("init held under LOS", wsc_model_seq_state(b.model), WSC_SEQ_INIT);
  v = wsc_model_read(b.model, WSC_REG_STATUS, &err);
  CHECK_EQ("no load pending after it", (v >> 3) & 1u, 0);
  bench_idle(&b, 10);
  v = wsc_model_read(b.model, WSC_REG_CNT_RSAT + 12, &err);
  CHECK_EQ("one load only while LOS holds", v, 1);
  CHECK_EQ("still init under LOS", wsc_model_seq_state(b.model), WSC_SEQ_INIT);

  /* Good block at clock c ends LOS at c + 4 and SEQ_INIT at its end */
  bench_block(&b, 1, 20, 20);
  bench_idle(&b, 1);
  bench_block(&b, 0, 0, 0);
  for (i = 1; i <= 4; i++) {
    CHECK_EQ("init until LOS ends", wsc_model_seq_state(b.model), WSC_SEQ_INIT);
    if (i < 4) {
      CHECK_EQ("LOS before c+4", wsc_model_los(b.model), 1);
    } else {
      CHECK_EQ("LOS ended from c+4", wsc_model_los(b.model), 0);
    }
    bench_idle(&b, 1);
  }
  CHECK_EQ("blind after LOS ends", wsc_model_seq_state(b.model), WSC_SEQ_CMA);
  v = wsc_model_read(b.model, WSC_REG_CNT_RSAT + 12, &err);
  CHECK_EQ("no second load", v, 1);
  wsc_model_free(b.model);
}

static void test_soft_reset(void)
{
  bench_t b;
  int err;
  uint32_t v;
  int i;
  int seen_start = 0;

  bench_open(&b, 16, 11);
  bench_block(&b, 1, 20, 3);
  bench_idle(&b, 40);
  CHECK_EQ("running", b.out.out_valid, 1);

  /* Set: the pipeline empties and the frame counter clears */
  bench_write(&b, WSC_REG_CTRL, 0x7, 0x1);
  bench_idle(&b, 1);
  CHECK_EQ("output held in the first clock of soft reset", b.out.out_valid, 1);
  bench_idle(&b, 1);
  CHECK_EQ("output cleared", b.out.out_valid, 0);
  v = bench_read(&b, WSC_REG_FRAME, &err);
  CHECK_EQ("frame cleared", v, 0);
  CHECK_EQ("seq idle", wsc_model_seq_state(b.model), WSC_SEQ_IDLE);

  /* Clear: the block of the next clock is block 0 of frame 0 */
  bench_write(&b, WSC_REG_CTRL, 0x6, 0x1);
  CHECK_EQ("seq idle in the first clock", wsc_model_seq_state(b.model), WSC_SEQ_IDLE);
  for (i = 0; i < 35; i++) {
    bench_clock(&b, 0, 0, 0, 0, 0, 0);
    if (b.out.out_valid && !seen_start) {
      seen_start = 1;
      CHECK_EQ("first block after soft reset starts frame", b.out.frame_start, 1);
      CHECK_EQ("first output clock after soft reset", i, 34);
    }
  }
  CHECK_EQ("seq blind after release", wsc_model_seq_state(b.model), WSC_SEQ_CMA);
  CHECK_EQ("output after soft reset", seen_start, 1);
  wsc_model_free(b.model);
}

/* =============================================================================
 * Carrier recovery
 * ============================================================================= */

static void test_carrier(void)
{
  wsc_carrier_t *stage = wsc_carrier_new(4);
  wsc_carrier_in_t in;
  wsc_carrier_out_t out;
  int clock;

  if (stage == NULL) {
    CHECK_EQ("carrier stage", 0, 1);
    return;
  }
  CHECK_EQ("lookahead S=4", wsc_carrier_lookahead(4), 4);
  CHECK_EQ("latency S=4", wsc_carrier_latency(4), 16);
  CHECK_EQ("lookahead S=16", wsc_carrier_lookahead(16), 1);

  /* QPSK point at 45 degrees: zero phase, Z = X rounded through rc7[0] */
  for (clock = 0; clock < 20; clock++) {
    int p;
    int k;
    memset(&in, 0, sizeof(in));
    in.rst_n    = 1;
    in.bps_half = 2;
    if (clock == 0) {
      in.x_valid = 1;
      for (p = 0; p < 2; p++) {
        for (k = 0; k < 4; k++) {
          in.x[p][k].re = 91;
          in.x[p][k].im = 91;
        }
      }
      in.sel_slot[0] = 0;
      in.x_tag.format = WSC_FMT_QPSK;
    }
    wsc_carrier_step(stage, &in, &out);
    if (clock == 6) {
      CHECK_EQ("short valid", out.short_valid, 1);
      CHECK_EQ("short phase", out.short_phase, 16);
      CHECK_EQ("short decision", out.short_dec[16][0][0], (1 << 3) | 1);
    }
    if (clock == 15) {
      CHECK_EQ("z not yet", out.z_valid, 0);
    }
    if (clock == 16) {
      CHECK_EQ("z valid at 12 + A", out.z_valid, 1);
      CHECK_EQ("phase", out.phase, 0);
      CHECK_EQ("z re", out.z[0][0].re, 91);
    }
  }
  wsc_carrier_free(stage);
}

/* =============================================================================
 * DPI wrappers
 * ============================================================================= */

static void test_dpi(void)
{
  static int in_re[64];
  static int in_im[64];
  static int hard[32];
  static int llr[192];
  static int pilot[32];
  static int cfg[WSC_CFG_WORDS];
  static int zeros[64];
  static int coef_re[44];
  static int coef_im[44];
  static int sel[4];
  static int z_re[32];
  static int z_im[32];
  static int dec[256];
  int pready, prdata, pslverr, out_valid, frame_start, format, irq;
  int op_ack, op_cancel, acc_sat, coef_epoch, coef_load, acc_epoch;
  int z_valid, z_format, z_frame_start, z_epoch, phase, short_valid, short_phase;
  wsc_cfg_t reset_cfg;
  void *model = wsc_dpi_new(16, 11);
  void *adapt;
  void *carrier;
  int clock;
  int first = -1;

  CHECK_EQ("dpi new", model != NULL, 1);
  if (model == NULL) {
    return;
  }
  CHECK_EQ("dpi rejects S=8", wsc_dpi_new(8, 11) == NULL, 1);
  wsc_dpi_step(model, 0, 0, 0, 0, 0, 0, 0, 1, in_re, in_im, &pready, &prdata, &pslverr,
               &out_valid, hard, llr, pilot, &frame_start, &format, &irq);
  CHECK_EQ("dpi pready in reset", pready, 0);
  for (clock = 0; clock < 40; clock++) {
    wsc_dpi_step(model, 1, clock == 0, clock == 0, 0, WSC_REG_ID, 0, 0, clock == 0, in_re, in_im,
                 &pready, &prdata, &pslverr, &out_valid, hard, llr, pilot, &frame_start, &format,
                 &irq);
    if (clock == 0) {
      CHECK_EQ("dpi ID", (uint32_t)prdata, 0x57534350u);
    }
    if (out_valid && first < 0) {
      first = clock;
      CHECK_EQ("dpi llr index", llr[(1 * 16 + 15) * 6 + 3], -10);
      CHECK_EQ("dpi hard index", hard[1 * 16 + 15], 0xA);
      CHECK_EQ("dpi frame start", frame_start, 1);
    }
  }
  CHECK_EQ("dpi latency", first, 34);
  CHECK_EQ("dpi coef probe", wsc_dpi_coef(model, 5), 1024);
  CHECK_EQ("dpi seq probe", wsc_dpi_seq_state(model), WSC_SEQ_CMA);
  CHECK_EQ("dpi reg probe", wsc_dpi_reg(model, WSC_REG_FRAME), 1 << 16);
  wsc_dpi_free(model);

  /* Stage wrappers */
  wsc_cfg_reset(&reset_cfg, 4);
  wsc_cfg_to_words(&reset_cfg, cfg);
  adapt = wsc_dpi_adapt_new(4, 7);
  CHECK_EQ("dpi adapt new", adapt != NULL, 1);
  if (adapt != NULL) {
    wsc_dpi_adapt_step(adapt, 1, 0, cfg, 0, 1, 0, 0, zeros, zeros, 0, zeros, zeros, 0, 0, 0,
                       1, zeros, zeros, 0, 0, 0, sel, &op_ack, &op_cancel, &acc_sat, coef_re,
                       coef_im, &coef_epoch, &coef_load, &acc_epoch);
    CHECK_EQ("dpi adapt slots", sel[3], 3);
    CHECK_EQ("dpi adapt load ack", op_ack, WSC_OP_LOAD);
    CHECK_EQ("dpi adapt acc after load", wsc_dpi_adapt_acc_re(adapt, 3), 0);
    wsc_dpi_adapt_free(adapt);
  }
  carrier = wsc_dpi_carrier_new(16);
  CHECK_EQ("dpi carrier new", carrier != NULL, 1);
  if (carrier != NULL) {
    for (clock = 0; clock < 14; clock++) {
      wsc_dpi_carrier_step(carrier, 1, 0, 2, clock == 0, zeros, zeros, 1, 1, 5, sel, &z_valid,
                           z_re, z_im, &z_format, &z_frame_start, &z_epoch, &phase, &short_valid,
                           &short_phase, dec);
      if (clock == 13) {
        CHECK_EQ("dpi carrier z valid", z_valid, 1);
        CHECK_EQ("dpi carrier epoch", z_epoch, 5);
        CHECK_EQ("dpi carrier phase of a tie", phase, 112);
      }
    }
    wsc_dpi_carrier_free(carrier);
  }
}


/* =============================================================================
 * Control unit alone: sequencer, coefficient requests, frames, monitors
 * ============================================================================= */

typedef struct {
  wsc_ctrl_t        ctrl;
  wsc_ctrl_pins_t   pins;
  wsc_ctrl_view_t   view;
  wsc_ctrl_events_t events;
  wsc_ctrl_drive_t  drive;
} ctrl_bench_t;

static void ctrl_open(ctrl_bench_t *b)
{
  memset(b, 0, sizeof(*b));
  wsc_ctrl_init(&b->ctrl, 16, 11);
  b->view.bank[0][0][5].re = 1024;
  b->view.bank[1][1][5].re = 1024;
}

/* One clock; pins, view and events apply to this clock only */
static void ctrl_clock(ctrl_bench_t *b)
{
  wsc_ctrl_drive(&b->ctrl, &b->pins, &b->view, &b->drive);
  wsc_ctrl_tick(&b->ctrl, &b->pins, &b->view, &b->drive, &b->events);
  memset(&b->pins, 0, sizeof(b->pins));
  memset(&b->events, 0, sizeof(b->events));
}

static void ctrl_write(ctrl_bench_t *b, uint32_t addr, uint32_t data)
{
  b->pins.psel    = 1;
  b->pins.penable = 1;
  b->pins.pwrite  = 1;
  b->pins.paddr   = addr;
  b->pins.pwdata  = data;
  b->pins.pstrb   = 0xF;
  ctrl_clock(b);
}

static uint32_t ctrl_reg(ctrl_bench_t *b, uint32_t addr)
{
  uint32_t data;

  wsc_ctrl_read(&b->ctrl, &b->view, addr, &data);
  return data;
}

/* Shadow writes and a commit at block 0 */
static void ctrl_setup(ctrl_bench_t *b, uint32_t acq_cma, uint32_t acq_dpc, uint32_t acq_hunt)
{
  ctrl_write(b, WSC_REG_ACQ_CMA, acq_cma);
  ctrl_write(b, WSC_REG_ACQ_DPC, acq_dpc);
  ctrl_write(b, WSC_REG_ACQ_HUNT, acq_hunt);
  ctrl_write(b, WSC_REG_COMMIT, 1);
  b->pins.in_valid = 1;
  ctrl_clock(b);
}

static void ctrl_blocks(ctrl_bench_t *b, int blocks)
{
  int i;

  for (i = 0; i < blocks; i++) {
    b->pins.in_valid = 1;
    ctrl_clock(b);
  }
}

static void test_ctrl_sequencer(void)
{
  ctrl_bench_t b;
  uint32_t v;
  int i;

  ctrl_open(&b);
  CHECK_EQ("idle after reset", b.ctrl.seq_state, WSC_SEQ_IDLE);

  /* CMA 3, QAM 2, DPC 1, settle 0, hunt 4 with one retry */
  ctrl_setup(&b, 3u | (2u << 16), 1u | (0u << 16), 4u | (1u << 16) | (4u << 20));
  CHECK_EQ("CMA first", b.ctrl.seq_state, WSC_SEQ_CMA);
  CHECK_EQ("active ACQ_CMA", ctrl_reg(&b, WSC_REG_ACQ_CMA + WSC_ACTIVE_OFFSET), 3u | (2u << 16));
  /* The commit block counts as the first block of SEQ_CMA */
  ctrl_blocks(&b, 1);
  CHECK_EQ("CMA after two blocks", b.ctrl.seq_state, WSC_SEQ_CMA);

  /* Fast loss stops the dwell count */
  b.view.fast_loss = 1;
  ctrl_blocks(&b, 5);
  CHECK_EQ("CMA held by fast loss", b.ctrl.seq_state, WSC_SEQ_CMA);
  CHECK_EQ("freeze under fast loss", b.drive.freeze, 1);
  b.view.fast_loss = 0;
  ctrl_clock(&b);
  CHECK_EQ("CMA without a block", b.ctrl.seq_state, WSC_SEQ_CMA);
  ctrl_blocks(&b, 1);
  CHECK_EQ("CMA_QAM after the third block", b.ctrl.seq_state, WSC_SEQ_CMA_QAM);
  ctrl_blocks(&b, 2);
  CHECK_EQ("DPC after two blocks", b.ctrl.seq_state, WSC_SEQ_DPC);
  ctrl_clock(&b);
  CHECK_EQ("DPC held", b.ctrl.seq_state, WSC_SEQ_DPC);
  CHECK_EQ("DPC_EN in DPC", (ctrl_reg(&b, WSC_REG_STATUS) >> 20) & 1u, 1);
  ctrl_blocks(&b, 1);
  CHECK_EQ("SEARCH", b.ctrl.seq_state, WSC_SEQ_SEARCH);
  ctrl_clock(&b);
  CHECK_EQ("search start in the first clock of SEARCH", b.drive.fls_start, 1);
  ctrl_clock(&b);
  CHECK_EQ("search start one clock", b.drive.fls_start, 0);

  /* Completion with a rotation request */
  b.events.fls_done  = 1;
  b.events.fls_best  = 5;
  b.events.rot_req   = 1;
  b.events.rot_angle = 77;
  ctrl_clock(&b);
  CHECK_EQ("SETTLE", b.ctrl.seq_state, WSC_SEQ_SETTLE);
  v = ctrl_reg(&b, WSC_REG_FLS_CMD);
  CHECK_EQ("FLS best and rotated", v, (5u << 16) | (1u << 24));
  CHECK_EQ("rotation pending", (ctrl_reg(&b, WSC_REG_STATUS) >> 21) & 1u, 1);
  CHECK_EQ("EVENT FLS_DONE", (b.ctrl.event_flags >> WSC_EV_FLS_DONE) & 1u, 1);

  /* Settle of 0 ends in its first clock */
  ctrl_clock(&b);
  CHECK_EQ("rotation driven", b.drive.op_rotate, 1);
  CHECK_EQ("rotation angle", b.drive.rot_angle, 77);
  CHECK_EQ("HUNT", b.ctrl.seq_state, WSC_SEQ_HUNT);
  b.events.op_ack = WSC_OP_ROTATE;
  ctrl_clock(&b);
  CHECK_EQ("rotation cleared", b.ctrl.rotate_pending, 0);
  CHECK_EQ("ROTATE counted", ctrl_reg(&b, WSC_REG_CNT_ROTATE), 1);

  /* Hunt times out once, then the retry times out */
  ctrl_blocks(&b, 3);
  CHECK_EQ("HUNT before timeout", b.ctrl.seq_state, WSC_SEQ_HUNT);
  ctrl_blocks(&b, 1);
  CHECK_EQ("retry search", b.ctrl.seq_state, WSC_SEQ_SEARCH);
  b.events.fls_done = 1;
  ctrl_clock(&b);
  ctrl_clock(&b);
  CHECK_EQ("HUNT again", b.ctrl.seq_state, WSC_SEQ_HUNT);
  ctrl_blocks(&b, 4);
  CHECK_EQ("restart after the retries", b.ctrl.seq_state, WSC_SEQ_RESTART);
  CHECK_EQ("identity load pending", b.ctrl.load_pending && b.ctrl.load_identity, 1);
  ctrl_clock(&b);
  CHECK_EQ("identity set driven", b.drive.stage[0][0][5].re, 1024);
  CHECK_EQ("RESTART waits for the load", b.ctrl.seq_state, WSC_SEQ_RESTART);
  b.events.op_ack = WSC_OP_LOAD;
  ctrl_clock(&b);
  CHECK_EQ("CMA after restart", b.ctrl.seq_state, WSC_SEQ_CMA);

  /* Through to HUNT with the pilots ready */
  ctrl_blocks(&b, 6);
  CHECK_EQ("SEARCH again", b.ctrl.seq_state, WSC_SEQ_SEARCH);
  b.events.fls_done = 1;
  ctrl_clock(&b);
  ctrl_clock(&b);
  CHECK_EQ("HUNT third", b.ctrl.seq_state, WSC_SEQ_HUNT);
  b.view.pilot.lock     = 1;
  b.view.pilot.phase_ok = 1;
  ctrl_clock(&b);
  CHECK_EQ("TRACK on the pilot check", b.ctrl.seq_state, WSC_SEQ_TRACK);
  ctrl_clock(&b);
  CHECK_EQ("DD in TRACK", b.drive.err_mode, WSC_ERR_DD);
  CHECK_EQ("fine frequency in TRACK", b.drive.freq_fine, 1);

  /* LOS freezes TRACK; its end moves to RESUME */
  b.view.los = 1;
  ctrl_blocks(&b, 300);
  CHECK_EQ("TRACK frozen", b.ctrl.seq_state, WSC_SEQ_TRACK);
  b.view.los = 0;
  ctrl_clock(&b);
  CHECK_EQ("RESUME after LOS", b.ctrl.seq_state, WSC_SEQ_RESUME);

  /* The pilots confirm at the second boundary */
  while (b.ctrl.frame_position != 0u) {
    ctrl_blocks(&b, 1);
  }
  ctrl_blocks(&b, 1);
  CHECK_EQ("RESUME after one boundary", b.ctrl.seq_state, WSC_SEQ_RESUME);
  for (i = 0; i < 127; i++) {
    ctrl_blocks(&b, 1);
  }
  CHECK_EQ("RESUME before the second boundary", b.ctrl.seq_state, WSC_SEQ_RESUME);
  ctrl_blocks(&b, 1);
  CHECK_EQ("TRACK at the second boundary", b.ctrl.seq_state, WSC_SEQ_TRACK);

  /* A re-initialization in TRACK runs the search again */
  b.events.op_ack = WSC_OP_REINIT;
  ctrl_clock(&b);
  CHECK_EQ("SEARCH after a re-initialization", b.ctrl.seq_state, WSC_SEQ_SEARCH);
  ctrl_clock(&b);
  CHECK_EQ("search start after it", b.drive.fls_start, 1);

  /* Wrong data in TRACK returns to DPC */
  b.events.fls_done = 1;
  ctrl_clock(&b);
  ctrl_clock(&b);
  ctrl_clock(&b);
  CHECK_EQ("TRACK directly", b.ctrl.seq_state, WSC_SEQ_TRACK);
  b.events.pilot.wrong = 1;
  ctrl_clock(&b);
  CHECK_EQ("DPC after wrong data", b.ctrl.seq_state, WSC_SEQ_DPC);
  CHECK_EQ("CNT_WRONG", ctrl_reg(&b, WSC_REG_CNT_WRONG), 1);

  /* RESUME without the pilots restarts after CONFIRM + 1 boundaries */
  ctrl_blocks(&b, 1);
  b.events.fls_done = 1;
  ctrl_clock(&b);
  ctrl_clock(&b);
  ctrl_clock(&b);
  CHECK_EQ("TRACK once more", b.ctrl.seq_state, WSC_SEQ_TRACK);
  b.view.los = 1;
  ctrl_clock(&b);
  b.view.los = 0;
  b.view.pilot.lock = 0;
  ctrl_clock(&b);
  CHECK_EQ("RESUME", b.ctrl.seq_state, WSC_SEQ_RESUME);
  for (i = 0; i < 4 * 128; i++) {
    ctrl_blocks(&b, 1);
  }
  CHECK_EQ("RESUME through CONFIRM boundaries", b.ctrl.seq_state, WSC_SEQ_RESUME);
  for (i = 0; i < 128; i++) {
    ctrl_blocks(&b, 1);
  }
  CHECK_EQ("RESTART after CONFIRM + 1 boundaries", b.ctrl.seq_state, WSC_SEQ_RESTART);
  CHECK_EQ("CONFIRM 0 refused", ctrl_reg(&b, WSC_REG_ACQ_HUNT) >> 20 & 15u, 4);
}

static void test_ctrl_requests(void)
{
  ctrl_bench_t b;

  ctrl_open(&b);
  ctrl_clock(&b);

  /* Rotation and re-initialization raised together: both pending */
  b.events.rot_req      = 1;
  b.events.rot_angle    = 300;
  b.events.pilot.duplicate = 1;
  ctrl_clock(&b);
  CHECK_EQ("re-initialization pending", b.ctrl.reinit_pending, 1);
  CHECK_EQ("rotation pending", b.ctrl.rotate_pending, 1);
  CHECK_EQ("SINGULAR from a duplicate", ctrl_reg(&b, WSC_REG_CNT_SING), 1);

  /* The engine applies the re-initialization: the rotation is cancelled */
  b.events.op_ack = WSC_OP_REINIT;
  ctrl_clock(&b);
  CHECK_EQ("re-initialization cleared", b.ctrl.reinit_pending, 0);
  CHECK_EQ("rotation cancelled", b.ctrl.rotate_pending, 0);
  CHECK_EQ("CNT_CANCEL", ctrl_reg(&b, WSC_REG_CNT_CANCEL), 1);
  CHECK_EQ("CNT_REINIT", ctrl_reg(&b, WSC_REG_CNT_REINIT), 1);
  CHECK_EQ("FLS CANCELLED", (ctrl_reg(&b, WSC_REG_FLS_CMD) >> 25) & 1u, 1);

  /* A request raised in the clock of another's application is cancelled */
  ctrl_write(&b, WSC_REG_COEF_CMD, 1);
  b.events.op_ack  = WSC_OP_LOAD;
  b.events.rot_req = 1;
  ctrl_clock(&b);
  CHECK_EQ("no rotation after a load clock", b.ctrl.rotate_pending, 0);
  CHECK_EQ("CNT_CANCEL two", ctrl_reg(&b, WSC_REG_CNT_CANCEL), 2);
  CHECK_EQ("CNT_LOAD", ctrl_reg(&b, WSC_REG_CNT_LOAD), 1);

  /* Counter written in the clock of its event reads 1; saturation holds */
  b.events.pilot.slip = 1;
  ctrl_write(&b, WSC_REG_CNT_SLIP, 0);
  CHECK_EQ("counter write in the event clock", ctrl_reg(&b, WSC_REG_CNT_SLIP), 1);
  b.ctrl.counters[12] = 0xFFFFFFFEu;
  b.events.pilot.slip = 1;
  ctrl_clock(&b);
  b.events.pilot.slip = 1;
  ctrl_clock(&b);
  CHECK_EQ("counter saturates", ctrl_reg(&b, WSC_REG_CNT_SLIP), 0xFFFFFFFFu);
  ctrl_write(&b, WSC_REG_CNT_SLIP, 0x1234u);
  CHECK_EQ("counter clears on write", ctrl_reg(&b, WSC_REG_CNT_SLIP), 0);

  /* Interrupt for every event bit */
  ctrl_write(&b, WSC_REG_EVENT, 0xFFFFFFFFu);
  ctrl_write(&b, WSC_REG_EVENT_MASK, 1u << WSC_EV_FREQ_SAT);
  ctrl_clock(&b);
  CHECK_EQ("irq low", b.drive.irq, 0);
  b.events.freq_sat = 1;
  ctrl_clock(&b);
  ctrl_clock(&b);
  CHECK_EQ("irq from FREQ_SAT", b.drive.irq, 1);
  CHECK_EQ("mask width", (ctrl_write(&b, WSC_REG_EVENT_MASK, 0xFFFFFFFFu), ctrl_reg(&b, WSC_REG_EVENT_MASK)),
           0x1FFFFF);
}

static void test_ctrl_frames(void)
{
  ctrl_bench_t b;
  int i;

  ctrl_open(&b);
  ctrl_blocks(&b, 10);
  CHECK_EQ("position 10", ctrl_reg(&b, WSC_REG_FRAME), 10u << 16);

  /* Realignment with a block: step, then add 120 + carry */
  b.events.align.valid     = 1;
  b.events.align.pos_delta = 120;
  b.events.align.num_delta = 0xFFFF;
  b.pins.in_valid          = 1;
  ctrl_clock(&b);
  CHECK_EQ("realigned", ctrl_reg(&b, WSC_REG_FRAME), (3u << 16) | 0u);

  /* Stale after UNLOCK: a target commit waits, a next-boundary commit not */
  b.events.pilot.unlock = 1;
  ctrl_clock(&b);
  CHECK_EQ("FRAME_STALE", (ctrl_reg(&b, WSC_REG_STATUS) >> 6) & 1u, 1);
  ctrl_write(&b, WSC_REG_FORMAT, 0);
  ctrl_write(&b, WSC_REG_COMMIT, 1u | 2u | (0u << 16));
  for (i = 0; i < 300; i++) {
    ctrl_blocks(&b, 1);
  }
  CHECK_EQ("target commit waits while stale", b.ctrl.commit_pending, 1);
  b.events.align.valid = 1;
  ctrl_clock(&b);
  CHECK_EQ("stale cleared by a realignment", b.ctrl.frame_stale, 0);
  while (b.ctrl.frame_position != 0u) {
    ctrl_blocks(&b, 1);
  }
  ctrl_blocks(&b, 1);
  CHECK_EQ("passed target applies at the next boundary", b.ctrl.commit_pending, 0);
  CHECK_EQ("format committed", ctrl_reg(&b, WSC_REG_FORMAT + WSC_ACTIVE_OFFSET), 0);
}

/* Tags of a commit before and after a realignment that reports a lane */
static void test_ctrl_lanes(void)
{
  ctrl_bench_t b;
  wsc_xtag_t   tag;

  ctrl_open(&b);
  ctrl_blocks(&b, 3);

  /* Before alignment the boundary is a block boundary */
  ctrl_write(&b, WSC_REG_FORMAT, 2);
  ctrl_write(&b, WSC_REG_COMMIT, 1);
  while (b.ctrl.frame_position != 0u) {
    ctrl_blocks(&b, 1);
  }
  ctrl_blocks(&b, 1);
  CHECK_EQ("unaligned commit format", b.drive.in_format, 2);
  CHECK_EQ("unaligned commit previous format", b.drive.in_format_prev, 2);
  CHECK_EQ("unaligned commit lane", b.drive.in_format_lane, 0);

  /* A realignment reports lane 5 of the received frame start */
  b.events.align.valid     = 1;
  b.events.align.pos_delta = 7;
  b.events.align.lane      = 5;
  b.pins.in_valid          = 1;
  ctrl_clock(&b);
  CHECK_EQ("lane held", b.ctrl.frame_lane, 5);
  ctrl_write(&b, WSC_REG_FORMAT, 0);
  ctrl_write(&b, WSC_REG_COMMIT, 1);
  while (b.ctrl.frame_position != 0u) {
    ctrl_blocks(&b, 1);
    CHECK_EQ("no lane away from the commit", b.drive.in_format_lane, 0);
  }
  ctrl_blocks(&b, 1);
  CHECK_EQ("aligned commit format", b.drive.in_format, 0);
  CHECK_EQ("aligned commit previous format", b.drive.in_format_prev, 2);
  CHECK_EQ("aligned commit lane", b.drive.in_format_lane, 5);
  memset(&tag, 0, sizeof(tag));
  tag.format      = b.drive.in_format;
  tag.format_prev = b.drive.in_format_prev;
  tag.format_lane = b.drive.in_format_lane;
  CHECK_EQ("symbol 4 in the old format", wsc_symbol_format(&tag, 4), 2);
  CHECK_EQ("symbol 5 in the new format", wsc_symbol_format(&tag, 5), 0);
  ctrl_blocks(&b, 1);
  CHECK_EQ("next block in one format", b.drive.in_format_prev, 0);

  /* A commit of the active format has no lane */
  ctrl_write(&b, WSC_REG_COMMIT, 1);
  while (b.ctrl.frame_position != 0u) {
    ctrl_blocks(&b, 1);
  }
  ctrl_blocks(&b, 1);
  CHECK_EQ("same-format commit lane", b.drive.in_format_lane, 0);

  /* Soft reset clears the lane */
  ctrl_write(&b, WSC_REG_CTRL, 1);
  ctrl_clock(&b);
  CHECK_EQ("lane cleared by a soft reset", b.ctrl.frame_lane, 0);
}

static void test_mon_taps_random(void);

static void test_ctrl_monitors(void)
{
  wsc_cplx_t m[2][2];
  wsc_cplx_t bank[2][2][WSC_MAX_TAPS];
  int64_t power;
  int64_t ref;
  static const int unity[2] = {256, 256};
  static const int apart[2] = {256, 362};
  static const int half[2]  = {256, 512};
  static const int zero[2]  = {0, 0};
  wsc_mon_taps_t mon;

  /* Logarithm */
  CHECK_EQ("L(1)", wsc_mon_log(1), 0);
  CHECK_EQ("L(2)", wsc_mon_log(2), 64);
  CHECK_EQ("L(3)", wsc_mon_log(3), 64 + 37);
  CHECK_EQ("L(1000)", wsc_mon_log(1000), 64 * 9 + 62);

  /* SNR: 10 dB is 40 quarter-dB steps; no error is 255 */
  CHECK_EQ("SNR 10 dB", wsc_mon_snr_code(10000, 1000), 40);
  CHECK_EQ("SNR no error", wsc_mon_snr_code(10000, 0), 255);
  CHECK_EQ("SNR below 0 dB", wsc_mon_snr_code(1000, 10000), 0);
  CHECK_EQ("LLR scale QPSK at 0 dB", wsc_mon_llr_scale(0, 0), 6);
  CHECK_EQ("LLR scale 16-QAM at 10 dB", wsc_mon_llr_scale(1, 40), 26);
  CHECK_EQ("LLR scale limit", wsc_mon_llr_scale(1, 80), 255);

  /* Singularity terms: identity and a rank-one matrix */
  memset(m, 0, sizeof(m));
  m[0][0].re = 1024;
  m[1][1].re = 1024;
  wsc_sing_terms(m, &power, &ref);
  CHECK_EQ("identity D", power, 1 << 24);
  CHECK_EQ("identity q", ref, 128);
  m[1][0].re = 1024;
  m[1][1].re = 0;
  wsc_sing_terms(m, &power, &ref);
  CHECK_EQ("rank one D", power, 0);

  /* PDL of a 6 dB column ratio; row 1 a symbol after row 0 */
  memset(bank, 0, sizeof(bank));
  bank[0][0][5].re = 1024;
  bank[1][1][5].re = 512;
  CHECK_EQ("taps valid", wsc_mon_taps(bank, 11, unity, &mon), 1);
  CHECK_EQ("PDL 6.0 dB", mon.pdl, 60);
  CHECK_EQ("DGD of a diagonal set", mon.dgd, 0);
  bank[1][1][5].re = 0;
  bank[1][1][7].re = 1024;
  wsc_mon_taps(bank, 11, unity, &mon);
  CHECK_EQ("PDL of equal rows", mon.pdl, 0);
  CHECK_EQ("DGD of one symbol within 1 % and a code", mon.dgd >= 253 && mon.dgd <= 259, 1);
  CHECK_EQ("delay of the centred row", mon.delay[0], 0);
  CHECK_EQ("delay of the row two taps late", mon.delay[1], 8);

  /* Identity taps behind AGC gains 3.01 dB apart, then gains that undo a
   * 6.02 dB column ratio */
  memset(bank, 0, sizeof(bank));
  bank[0][0][5].re = 1024;
  bank[1][1][5].re = 1024;
  CHECK_EQ("gains valid", wsc_mon_taps(bank, 11, apart, &mon), 1);
  CHECK_EQ("PDL of the gains alone 3.0 dB", mon.pdl, 30);
  CHECK_EQ("DGD of the gains alone", mon.dgd, 0);
  bank[1][1][5].re = 512;
  wsc_mon_taps(bank, 11, apart, &mon);
  CHECK_EQ("PDL of taps and gains 3.0 dB within 0.1 dB", mon.pdl >= 29 && mon.pdl <= 31, 1);
  bank[1][1][5].re = 724;
  wsc_mon_taps(bank, 11, apart, &mon);
  CHECK_EQ("PDL of taps that undo the gains", mon.pdl, 0);
  CHECK_EQ("zero gains not valid", wsc_mon_taps(bank, 11, zero, &mon), 0);

  /* PDL at 45 degrees: the cross entry scales by g0*g1 */
  memset(bank, 0, sizeof(bank));
  bank[0][0][5].re = 1024;
  bank[0][1][5].re = 512;
  bank[1][0][5].re = 512;
  bank[1][1][5].re = 1024;
  wsc_mon_taps(bank, 11, unity, &mon);
  CHECK_EQ("PDL 9.5 dB at 45 degrees", mon.pdl, 95);
  wsc_mon_taps(bank, 11, half, &mon);
  CHECK_EQ("PDL 11.8 dB at 45 degrees behind gains 2:1 within 0.1 dB",
           mon.pdl >= 117 && mon.pdl <= 119, 1);

  /* A rank-one set reads the largest DGD code */
  bank[0][1][5].re = 1024;
  bank[1][0][5].re = 1024;
  CHECK_EQ("singular set valid", wsc_mon_taps(bank, 11, unity, &mon), 1);
  CHECK_EQ("DGD of a singular set", mon.dgd, 4095);
  memset(bank, 0, sizeof(bank));
  CHECK_EQ("zero bank not valid", wsc_mon_taps(bank, 11, unity, &mon), 0);
  CHECK_EQ("zero bank PDL", mon.pdl, 0);
  CHECK_EQ("zero bank DGD", mon.dgd, 0);

  /* Random sets against a direct evaluation in double precision */
  test_mon_taps_random();
}

/* PDL in dB, DGD in symbols and row delays in taps of a set, directly from
 * H0 = sum M[t]*G and H1 = sum (t - C)*M[t]*G */
static void taps_direct(const wsc_cplx_t bank[2][2][WSC_MAX_TAPS], int taps, const int gain[2],
                        double *pdl_db, double *dgd, double delay[2])
{
  double complex h0[2][2];
  double complex h1[2][2];
  double complex det;
  double complex b[2][2];
  double complex disc;
  double a;
  double bb;
  double complex e;
  double root;
  int centre = (taps - 1) / 2;
  int p;
  int q;
  int t;

  for (p = 0; p < 2; p++) {
    for (q = 0; q < 2; q++) {
      h0[p][q] = 0.0;
      h1[p][q] = 0.0;
      for (t = 0; t < taps; t++) {
        double complex m = bank[p][q][t].re + I * bank[p][q][t].im;
        h0[p][q] += m * gain[q];
        h1[p][q] += (t - centre) * m * gain[q];
      }
    }
  }
  a    = cabs(h0[0][0]) * cabs(h0[0][0]) + cabs(h0[1][0]) * cabs(h0[1][0]);
  bb   = cabs(h0[0][1]) * cabs(h0[0][1]) + cabs(h0[1][1]) * cabs(h0[1][1]);
  e    = conj(h0[0][0]) * h0[0][1] + conj(h0[1][0]) * h0[1][1];
  root = sqrt((a - bb) * (a - bb) + 4.0 * cabs(e) * cabs(e));
  *pdl_db = 10.0 * log10((a + bb + root) / (a + bb - root));
  det = h0[0][0] * h0[1][1] - h0[0][1] * h0[1][0];
  b[0][0] = h0[1][1] * h1[0][0] - h0[0][1] * h1[1][0];
  b[0][1] = h0[1][1] * h1[0][1] - h0[0][1] * h1[1][1];
  b[1][0] = h0[0][0] * h1[1][0] - h0[1][0] * h1[0][0];
  b[1][1] = h0[0][0] * h1[1][1] - h0[1][0] * h1[0][1];
  disc = (b[0][0] - b[1][1]) * (b[0][0] - b[1][1]) + 4.0 * b[0][1] * b[1][0];
  *dgd = 0.5 * sqrt(cabs(disc)) / cabs(det);
  for (p = 0; p < 2; p++) {
    double n = creal(h1[p][0] * conj(h0[p][0]) + h1[p][1] * conj(h0[p][1]));
    double r = cabs(h0[p][0]) * cabs(h0[p][0]) + cabs(h0[p][1]) * cabs(h0[p][1]);
    delay[p] = n / r;
  }
}

static uint32_t draw(uint64_t *state)
{
  *state = *state * 6364136223846793005u + 1442695040888963407u;
  return (uint32_t)(*state >> 33);
}

/* Random sets of taps within +-800 behind gains near unity */
static void test_mon_taps_random(void)
{
  uint64_t rng = 11u;
  int bad_pdl = 0;
  int bad_dgd = 0;
  int bad_delay = 0;
  int n;

    for (n = 0; n < 400; n++) {
    wsc_cplx_t bank[2][2][WSC_MAX_TAPS];
    wsc_mon_taps_t mon;
    int taps = (n & 1) ? 11 : 7;
    int gain[2];
    double pdl_db;
    double dgd;
    double delay[2];
    double want;
    int p;
    int q;
    int t;

    memset(bank, 0, sizeof(bank));
    gain[0] = 200 + (int)(draw(&rng) % 120u);
    gain[1] = 200 + (int)(draw(&rng) % 120u);
    for (p = 0; p < 2; p++) {
      for (q = 0; q < 2; q++) {
        for (t = 0; t < taps; t++) {
          bank[p][q][t].re = (int)(draw(&rng) % 1601u) - 800;
          bank[p][q][t].im = (int)(draw(&rng) % 1601u) - 800;
        }
      }
    }
    if (!wsc_mon_taps(bank, taps, gain, &mon)) {
      bad_pdl++;
      continue;
    }
    taps_direct(bank, taps, gain, &pdl_db, &dgd, delay);

    /* PDL within a code and 2 % of the eigenvalue difference over their
     * sum, below 10 dB */
    want = 10.0 * pdl_db;
    if (want < 100.0) {
      double g = (pow(10.0, pdl_db / 10.0) - 1.0) / (pow(10.0, pdl_db / 10.0) + 1.0);
      if (fabs(mon.pdl - want) > 1.0 + 100.0 / log(10.0) * 2.0 / (1.0 - g * g) * 0.02 * g) {
        bad_pdl++;
      }
    }

    /* DGD within 1 %, a code and the cuts, below the largest code */
    want = 256.0 * dgd;
    if (want < 4000.0 && fabs(mon.dgd - want) > 2.0 + 0.02 * want) {
      bad_dgd++;
    }
    for (p = 0; p < 2; p++) {
      double quarters = floor(4.0 * delay[p]);
      int centre = (taps - 1) / 2;
      if (quarters > 4 * centre) quarters = 4 * centre;
      if (quarters < -4 * centre) quarters = -4 * centre;
      if (fabs(mon.delay[p] - quarters) > 1.0) {
        bad_delay++;
      }
    }
  }
  CHECK_EQ("random sets: PDL off the direct value", bad_pdl, 0);
  CHECK_EQ("random sets: DGD off the direct value", bad_dgd, 0);
  CHECK_EQ("random sets: row delay off the direct value", bad_delay, 0);
}

static void test_ctrl_singularity(void)
{
  ctrl_bench_t b;
  int declared_at = -1;
  int i;

  ctrl_open(&b);

  /* Rank-one bank with the reset CHECKS of 4: declared at the fourth
   * decision, each 33 clocks apart */
  b.view.bank[1][0][5].re = 1024;
  b.view.bank[1][1][5].re = 0;
  for (i = 0; i < 200 && declared_at < 0; i++) {
    ctrl_clock(&b);
    if (b.ctrl.reinit_pending) {
      declared_at = i;
    }
  }
  /* The first clock is SEQ_IDLE without adapt; copies at 1, 34, 67, 100 */
  CHECK_EQ("declared at the fourth decision", declared_at, 100 + 32);
  CHECK_EQ("SINGULAR counted", ctrl_reg(&b, WSC_REG_CNT_SING), 1);
  CHECK_EQ("REINIT_PEND", (ctrl_reg(&b, WSC_REG_STATUS) >> 7) & 1u, 1);

  /* An epoch change drops the evaluation and clears the count */
  b.events.op_ack = WSC_OP_REINIT;
  ctrl_clock(&b);
  b.view.acc_epoch = 1;
  for (i = 0; i < 200; i++) {
    ctrl_clock(&b);
  }
  CHECK_EQ("no check while bank and accumulator epochs differ", b.ctrl.reinit_pending, 0);
}

/* =============================================================================
 * Pilot unit alone
 * ============================================================================= */

/* Transmitted quadrant of symbol n of polarization p for a frame offset; -1
 * for a data symbol */
static int tx_pilot_quadrant(int p, long n, int first_frame)
{
  long sym   = n % WSC_FRAME_SYMBOLS;
  int frame  = (int)((n / WSC_FRAME_SYMBOLS + first_frame) & 0xFFFF);
  int j;
  int q;
  int i;

  if (sym % 32 != 0) {
    return -1;
  }
  j = (int)(sym / 32);
  if (j < 8 || j > 15) {
    return wsc_pilot_quadrant_of(p, j);
  }
  q = wsc_pilot_quadrant_of(p, 7);
  for (i = 0; i + 8 <= j; i++) {
    q = (q + 2 * ((frame >> (2 * i + p)) & 1)) & 3;
  }
  return q;
}

static wsc_cplx_t corner(int q, int a)
{
  wsc_cplx_t z;

  z.re = (q == 0 || q == 3) ? a : -a;
  z.im = (q == 0 || q == 1) ? a : -a;
  return z;
}

static wsc_cplx_t rotate_quarters(wsc_cplx_t z, int n)
{
  wsc_cplx_t o = z;
  int i;

  for (i = 0; i < (n & 3); i++) {
    int re = o.re;
    o.re   = -o.im;
    o.im   = re;
  }
  return o;
}

/* Feeds blocks of a QPSK stream whose symbol 0 is frame symbol 'lead' of
 * frame 'first_frame'; the receiver sees lanes exchanged when swap is set
 * and lane o rotated by rot[o] quarter turns */
static void test_pilot_stream(int symbols, int lead, int first_frame, int swap, int rot0,
                              int rot1)
{
  wsc_pilot_t *u = wsc_pilot_new(symbols);
  wsc_pilot_in_t in;
  wsc_pilot_out_t out;
  wsc_cplx_t tx[WSC_NUM_POL][WSC_MAX_SYMBOLS];
  wsc_cplx_t sent[64][WSC_NUM_POL][WSC_MAX_SYMBOLS];
  long sent_n[64];
  int rot[2];
  unsigned rng = 12345u;
  long n       = 0;
  int blocks   = 12 * WSC_FRAME_SYMBOLS / symbols;
  int lock_seen = 0;
  int number_ok = 0;
  int phase_ok  = 0;
  int aligns    = 0;
  int mismatches = 0;
  int flags_bad  = 0;
  int wrong      = 0;
  int b;
  int k;
  int p;

  rot[0] = rot0;
  rot[1] = rot1;
  memset(&in, 0, sizeof(in));
  wsc_cfg_reset(&in.cfg, symbols);
  in.rst_n = 1;
  for (b = 0; b < blocks + 4; b++) {
    int valid = b < blocks && (b % 7) != 3;
    in.z_valid = valid;
    memset(in.z, 0, sizeof(in.z));
    if (valid) {
      for (k = 0; k < symbols; k++) {
        for (p = 0; p < WSC_NUM_POL; p++) {
          long idx = n + lead + k;
          int q    = tx_pilot_quadrant(p, idx, first_frame);
          if (q < 0) {
            rng = rng * 1103515245u + 12345u;
            q   = (int)((rng >> 16) & 3u);
          }
          tx[p][k] = corner(q, 91);
        }
        for (p = 0; p < WSC_NUM_POL; p++) {
          in.z[p][k] = rotate_quarters(tx[p ^ swap][k], rot[p]);
        }
      }
      memcpy(sent[b & 63], tx, sizeof(tx));
      sent_n[b & 63] = n + lead;
      n += symbols;
    }
    wsc_pilot_step(u, &in, &out);

    /* Output of the block of the previous clock */
    if (out.zp_valid && out.status.number_valid && out.status.phase_ok) {
      int prev = (b - 1) & 63;
      for (p = 0; p < WSC_NUM_POL; p++) {
        for (k = 0; k < symbols; k++) {
          int is_pilot = (sent_n[prev] + k) % 32 == 0;
          if (out.zp[p][k].re != sent[prev][p][k].re || out.zp[p][k].im != sent[prev][p][k].im) {
            mismatches++;
          }
          if (out.zp_pilot[p][k] != is_pilot) {
            flags_bad++;
          }
        }
      }
      number_ok++;
    }
    lock_seen |= out.events.lock;
    phase_ok |= out.status.phase_ok;
    aligns += out.align.valid;
    wrong += out.events.wrong;
  }
  CHECK_EQ("pilot lock", lock_seen, 1);
  CHECK_EQ("pilot swap", out.status.swap, swap);
  CHECK_EQ("pilot position", out.status.position, (32 - lead % 32) % 32);
  CHECK_EQ("quadrant X", out.status.quadrant[0], (4 - rot[swap]) & 3);
  CHECK_EQ("quadrant Y", out.status.quadrant[1], (4 - rot[1 - swap]) & 3);
  CHECK_EQ("number valid", out.status.number_valid, 1);
  CHECK_EQ("phase check passed", phase_ok, 1);
  CHECK_EQ("no wrong data", wrong, 0);
  CHECK_EQ("blocks compared after resolution", number_ok > 100, 1);
  CHECK_EQ("corrected symbols equal the transmitted ones", mismatches, 0);
  CHECK_EQ("pilot flags", flags_bad, 0);
  CHECK_EQ("one realignment per frame after the number", aligns >= 5, 1);
  CHECK_EQ("received frame number", out.status.frame_num,
           (int)(((n + lead - 1) / WSC_FRAME_SYMBOLS + first_frame) & 0xFFFF));
  wsc_pilot_free(u);
}

static void test_pilot(void)
{
  CHECK_EQ("sync word X", wsc_pilot_sync_word(0), 0xC790);
  CHECK_EQ("sync word Y", wsc_pilot_sync_word(1), 0x3020);
  test_pilot_stream(16, 0, 0, 0, 0, 0);
  test_pilot_stream(16, 100, 4000, 0, 1, 3);
  test_pilot_stream(16, 1001, 65533, 1, 2, 1);
  test_pilot_stream(4, 37, 7, 1, 3, 0);
  test_pilot_stream(4, 2047, 123, 0, 0, 2);
}

/* =============================================================================
 * Blind error unit with DPC, false-lock search and DD error unit
 * ============================================================================= */

static void test_blind_modes(void)
{
  int rings[WSC_RINGS_TOTAL] = {16384, 3277, 16384, 29491, 780, 4941, 11703, 20753, 28867, 38229};
  int moduli[3] = {16384, 21627, 22626};
  int programmed[3] = {16384, 16384, 22626};
  wsc_cplx_t x;
  wsc_cplx_t e;
  int ring;

  CHECK_EQ("cma modulus qpsk", wsc_cma_modulus(WSC_FMT_QPSK), 16384);
  CHECK_EQ("cma modulus 16-QAM", wsc_cma_modulus(WSC_FMT_QAM16), 21627);
  CHECK_EQ("cma modulus 64-QAM", wsc_cma_modulus(WSC_FMT_QAM64), 22626);

  /* Plain CMA: dP = rnd(16384 - 4096, 4) = 768, e = rnd(768*64, 10) */
  x.re = 64;
  x.im = 0;
  e = wsc_blind_symbol(WSC_FMT_QPSK, WSC_ADAPT_ERR_CMA, rings, moduli, x, &ring);
  CHECK_EQ("plain cma qpsk", e.re, 48);

  /* 16-QAM on the middle ring: CMA-QAM gives zero, plain CMA pulls out */
  x.re = 128;
  e = wsc_blind_symbol(WSC_FMT_QAM16, WSC_ADAPT_ERR_CMA_QAM, rings, moduli, x, &ring);
  CHECK_EQ("cma-qam middle ring", e.re, 0);
  CHECK_EQ("middle ring class", ring, 1);
  e = wsc_blind_symbol(WSC_FMT_QAM16, WSC_ADAPT_ERR_CMA, rings, moduli, x, &ring);
  CHECK_EQ("plain cma 16-QAM", e.re, 41);
  CHECK_EQ("class found in plain cma", ring, 1);

  /* A programmed 16-QAM modulus of 16384: dP = rnd(16384 - 16384, 4) = 0 */
  e = wsc_blind_symbol(WSC_FMT_QAM16, WSC_ADAPT_ERR_CMA, rings, programmed, x, &ring);
  CHECK_EQ("plain cma 16-QAM with the modulus of QPSK", e.re, 0);
  e = wsc_blind_symbol(WSC_FMT_QAM16, WSC_ADAPT_ERR_DD, rings, moduli, x, &ring);
  CHECK_EQ("dd mode gives cma-qam", e.re, 0);
  e = wsc_blind_symbol(WSC_FMT_QAM16, 3, rings, moduli, x, &ring);
  CHECK_EQ("mode 3 gives cma-qam", e.re, 0);

  /* 64-QAM outer class */
  x.re = 170;
  x.im = 100;
  wsc_blind_symbol(WSC_FMT_QAM64, WSC_ADAPT_ERR_CMA_QAM, rings, moduli, x, &ring);
  CHECK_EQ("64-QAM class of power 38900", ring, 5);
}

static void test_dpc_cordic(void)
{
  wsc_cplx_t a;
  wsc_cplx_t b;
  int n;
  int worst = 0;
  unsigned seed = 12345;
  static const int steps[9] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41};

  for (n = 0; n < 9; n++) {
    CHECK_EQ("cordic step angle", wsc_dpc_cordic_step(n),
             (int)floor(65536.0 * atan(ldexp(1.0, -n)) / (2.0 * 3.141592653589793) + 0.5));
    CHECK_EQ("cordic step table", wsc_dpc_cordic_step(n), steps[n]);
  }

  /* Known vectors. The steps leave a residue of up to 4 units, so the zero
   * vector difference gives 2, traced by hand through the nine steps
   * (z: 16392, 8200, 3364, 809, 65048, 163, 65373, 0, 81, 40). */
  a.re = 128; a.im = 0; b.re = 128; b.im = 0;
  CHECK_EQ("cordic 0", wsc_dpc_cordic(a, b), 2);
  a.re = 0; a.im = 128;
  CHECK_EQ("cordic +90", abs(wsc_dpc_cordic(a, b) - 1024) <= 4, 1);
  a.re = -128; a.im = 0;
  CHECK_EQ("cordic 180", abs(wsc_dpc_cordic(a, b) - 2048) <= 4, 1);
  a.re = 0; a.im = -128;
  CHECK_EQ("cordic -90", abs(wsc_dpc_cordic(a, b) - 3072) <= 4, 1);
  a.re = 128; a.im = 128;
  CHECK_EQ("cordic +45", abs(wsc_dpc_cordic(a, b) - 512) <= 4, 1);
  a.re = 128; a.im = 0; b.re = 128; b.im = 128;
  CHECK_EQ("cordic -45", abs(wsc_dpc_cordic(a, b) - 3584) <= 4, 1);
  a.re = 2047; a.im = 2047; b.re = -2047; b.im = 2047;
  CHECK_EQ("cordic full scale -90", abs(wsc_dpc_cordic(a, b) - 3072) <= 4, 1);
  /* (3 + j) against (1 + j): -0.4636 rad = -302.2 units */
  a.re = 121; a.im = 40; b.re = 40; b.im = 40;
  n = wsc_dpc_cordic(a, b);
  CHECK_EQ("cordic 16-QAM -0.46 rad within 4", abs(n - (4096 - 302)) <= 4, 1);

  /* Within 4 units of atan2 when |X1 X2*| >= 3000 */
  for (n = 0; n < 20000; n++) {
    double exact;
    double u;
    double w;
    int got;
    int diff;
    seed = seed * 1103515245u + 12345u;
    a.re = (int)((seed >> 8) % 4095) - 2047;
    seed = seed * 1103515245u + 12345u;
    a.im = (int)((seed >> 8) % 4095) - 2047;
    seed = seed * 1103515245u + 12345u;
    b.re = (int)((seed >> 8) % 4095) - 2047;
    seed = seed * 1103515245u + 12345u;
    b.im = (int)((seed >> 8) % 4095) - 2047;
    if ((n & 3) == 0) {
      a.re /= 16; a.im /= 16; b.re /= 16; b.im /= 16;
    }
    u = (double)a.re * b.re + (double)a.im * b.im;
    w = (double)a.im * b.re - (double)a.re * b.im;
    if (sqrt(u * u + w * w) < 3000.0) {
      continue;
    }
    exact = atan2(w, u) * 4096.0 / (2.0 * 3.141592653589793);
    got = wsc_dpc_cordic(a, b);
    diff = (int)floor(got - exact + 0.5);
    diff = ((diff % 4096) + 4096 + 2048) % 4096 - 2048;
    if (abs(diff) > worst) {
      worst = abs(diff);
    }
  }
  CHECK_EQ("cordic within 4 units of atan2", worst <= 4, 1);
}

/* Sets of the tables of the specification, positive phases of h1 <= h2 */
static void check_phase_set(int format, int h1, int h2, int count, int zero, const int *positive,
                            int n_positive)
{
  int got[WSC_DPC_MAX_PHASES];
  int rev[WSC_DPC_MAX_PHASES];
  int n = wsc_dpc_test_phases(format, h1, h2, got);
  int m = wsc_dpc_test_phases(format, h2, h1, rev);
  int i;
  int k = 0;

  CHECK_EQ("test phase count", n, count);
  CHECK_EQ("test phase count of swapped classes", m, count);
  for (i = 0; i < n && i < m; i++) {
    CHECK_EQ("swapped classes give the same set", rev[i], got[i]);
  }
  for (i = 0; i < n; i++) {
    CHECK_EQ("set symmetric about zero", got[i], -got[n - 1 - i]);
    if (got[i] == 0) {
      CHECK_EQ("zero in set", zero, 1);
    }
    if (got[i] > 0) {
      CHECK_EQ("positive phase", k < n_positive ? positive[k] : -1, got[i]);
      k++;
    }
  }
  CHECK_EQ("positive phases listed", k, n_positive);
}

static void test_dpc_tables(void)
{
  static const struct {
    int h1;
    int h2;
    int n;
    int zero;
    int count;
    int pos[10];
  } q64[] = {
    {0, 0, 1, 1, 0, {0}},
    {0, 1, 3, 1, 1, {302}},
    {0, 2, 4, 0, 2, {160, 383}},
    {0, 3, 5, 1, 2, {248, 419}},
    {0, 4, 2, 0, 1, {108}},
    {0, 5, 1, 1, 0, {0}},
    {1, 1, 5, 1, 2, {302, 419}},
    {1, 2, 12, 0, 6, {81, 143, 160, 338, 383, 462}},
    {1, 3, 13, 1, 6, {54, 117, 248, 302, 419, 474}},
    {1, 4, 6, 0, 3, {108, 195, 410}},
    {1, 5, 3, 1, 1, {302}},
    {2, 2, 9, 1, 4, {224, 257, 319, 481}},
    {2, 3, 20, 0, 10, {36, 88, 135, 160, 221, 260, 383, 393, 408, 445}},
    {2, 4, 8, 0, 4, {52, 267, 276, 491}},
    {2, 5, 4, 0, 2, {160, 383}},
    {3, 3, 13, 1, 6, {171, 185, 248, 356, 419, 496}},
    {3, 4, 10, 0, 5, {108, 140, 312, 356, 497}},
    {3, 5, 5, 1, 2, {248, 419}},
    {4, 4, 3, 1, 1, {215}},
    {4, 5, 2, 0, 1, {108}},
    {5, 5, 1, 1, 0, {0}},
  };
  static const int p302[1] = {302};
  static const int p419[1] = {419};
  int rings[WSC_RINGS_TOTAL] = {16384, 3277, 16384, 29491, 780, 4941, 11703, 20753, 28867, 38229};
  unsigned i;

  /* QPSK and 16-QAM */
  check_phase_set(WSC_FMT_QPSK, 0, 0, 1, 1, NULL, 0);
  check_phase_set(WSC_FMT_QAM16, 0, 0, 1, 1, NULL, 0);
  check_phase_set(WSC_FMT_QAM16, 0, 2, 1, 1, NULL, 0);
  check_phase_set(WSC_FMT_QAM16, 2, 2, 1, 1, NULL, 0);
  check_phase_set(WSC_FMT_QAM16, 0, 1, 2, 0, p302, 1);
  check_phase_set(WSC_FMT_QAM16, 1, 2, 2, 0, p302, 1);
  check_phase_set(WSC_FMT_QAM16, 1, 1, 3, 1, p419, 1);

  /* 64-QAM */
  for (i = 0; i < sizeof(q64) / sizeof(q64[0]); i++) {
    check_phase_set(WSC_FMT_QAM64, q64[i].h1, q64[i].h2, q64[i].n, q64[i].zero, q64[i].pos,
                    q64[i].count);
  }

  /* Selection: smallest wrapped difference, the positive one on a tie */
  CHECK_EQ("wrap 512", wsc_dpc_wrap(512), -512);
  CHECK_EQ("wrap -513", wsc_dpc_wrap(-513), 511);
  CHECK_EQ("wrap 4095", wsc_dpc_wrap(4095), -1);
  CHECK_EQ("select 209 on (1, 1)", wsc_dpc_select(WSC_FMT_QAM16, 1, 1, 209), 209);
  CHECK_EQ("select 210 on (1, 1)", wsc_dpc_select(WSC_FMT_QAM16, 1, 1, 210), -209);
  CHECK_EQ("select tie on (0, 1)", wsc_dpc_select(WSC_FMT_QAM16, 0, 1, 0), 302);
  CHECK_EQ("select tie at 512 on (0, 0)", wsc_dpc_select(WSC_FMT_QAM16, 0, 0, 512), -512);
  CHECK_EQ("select quarter turn on qpsk", wsc_dpc_select(WSC_FMT_QPSK, 0, 0, 1024 + 30), 30);
  CHECK_EQ("select 0.46 rad pair", wsc_dpc_select(WSC_FMT_QAM16, 1, 0, 302 + 5), 5);

  /* Weights */
  CHECK_EQ("weight off", wsc_dpc_weight(0, rings[3], rings[3]), 64);
  CHECK_EQ("weight outer 16-QAM", wsc_dpc_weight(1, rings[3], rings[3]), 207);
  CHECK_EQ("weight inner 16-QAM", wsc_dpc_weight(1, rings[1], rings[1]), 3);
  CHECK_EQ("weight unity", wsc_dpc_weight(1, 16384, 16384), 64);
  CHECK_EQ("weight clamped", wsc_dpc_weight(1, rings[9], rings[9]), 255);
}

/* One block through the blind error unit: DPC sum of four equal pairs */
static void test_blind_stage(void)
{
  wsc_blind_t *stage = wsc_blind_new(16);
  wsc_blind_in_t in;
  wsc_blind_out_t out;
  int clock;
  int k;

  if (stage == NULL) {
    CHECK_EQ("blind stage", 0, 1);
    return;
  }
  for (clock = 0; clock < 12; clock++) {
    memset(&in, 0, sizeof(in));
    in.rst_n = 1;
    wsc_cfg_reset(&in.cfg, 16);
    in.err_mode = WSC_ADAPT_ERR_CMA_QAM;
    in.sel_slot[0] = 0;
    in.sel_slot[1] = 4;
    in.sel_slot[2] = 8;
    in.sel_slot[3] = 12;
    if (clock == 0) {
      in.x_valid = 1;
      in.dpc_en = 1;
      in.x_tag.format = WSC_FMT_QAM16;
      in.x_tag.epoch = 5;
      /* (3 + j) against (1 + 3j) rotated: 0.4636 - 1.249 rad, class (1, 1) */
      for (k = 0; k < 16; k++) {
        in.x[0][k].re = 121;
        in.x[0][k].im = 40;
        in.x[1][k].re = 40;
        in.x[1][k].im = 121;
      }
    }
    wsc_blind_step(stage, &in, &out);
    if (clock == 7) {
      CHECK_EQ("no pair before clock 8", out.pair_valid, 0);
    }
    if (clock == 8) {
      CHECK_EQ("error valid at 8", out.e_valid, 1);
      CHECK_EQ("error epoch", out.e_epoch, 5);
      CHECK_EQ("pair valid at 8", out.pair_valid, 1);
      CHECK_EQ("pair classes", out.pair_ring[0] * 8 + out.pair_ring[1], 9);
      /* 18.296 - 71.704 degrees = -607.7 units */
      CHECK_EQ("pair angle near -0.93 rad", abs(out.pair_angle - 3488) <= 4, 1);
      CHECK_EQ("pair format", out.pair_format, WSC_FMT_QAM16);
      CHECK_EQ("dpc not yet", out.dpc_valid, 0);
    }
    if (clock == 10) {
      CHECK_EQ("dpc valid at 10", out.dpc_valid, 1);
      CHECK_EQ("dpc epoch", out.dpc_epoch, 5);
      /* -607.7 is 416.3 modulo a quarter turn, against the test phase 419 */
      CHECK_EQ("dpc sum of four pairs", abs(out.dpc_phase - 4 * (416 - 419)) <= 16, 1);
      CHECK_EQ("dpc sum of four equal pairs", out.dpc_phase % 4, 0);
    }
    if (clock == 11) {
      CHECK_EQ("dpc one clock", out.dpc_valid, 0);
    }
  }
  wsc_blind_free(stage);
}

static void fls_inputs(wsc_fls_in_t *in, int format, int pairs, int margin)
{
  memset(in, 0, sizeof(*in));
  in->rst_n = 1;
  wsc_cfg_reset(&in->cfg, 16);
  in->cfg.format = format;
  in->cfg.fls_pairs = pairs;
  in->cfg.fls_margin = margin;
}

static void test_fls(void)
{
  wsc_fls_t *stage = wsc_fls_new();
  wsc_fls_in_t in;
  wsc_fls_out_t out;
  int clock;
  int done_at = -1;

  if (stage == NULL) {
    CHECK_EQ("fls stage", 0, 1);
    return;
  }
  CHECK_EQ("offsets qpsk", wsc_fls_offsets(WSC_FMT_QPSK), 16);
  CHECK_EQ("offsets 64-QAM", wsc_fls_offsets(WSC_FMT_QAM64), 64);
  CHECK_EQ("square at grid 0", wsc_fls_square(WSC_FMT_QPSK, 0, 0, 100, 0), 10000);
  CHECK_EQ("square at grid 58", wsc_fls_square(WSC_FMT_QPSK, 0, 0, 100, 58), 16);
  CHECK_EQ("square at the quarter edge", wsc_fls_square(WSC_FMT_QPSK, 0, 0, 512, 0), 262144);

  /* QPSK pairs at a static 100 units: start at clock 0, 8 pairs from clock
   * 2, counted at 7..14, picking from clock 16, result at 23 */
  for (clock = 0; clock < 30; clock++) {
    fls_inputs(&in, WSC_FMT_QPSK, 8, 1);
    in.acc_epoch = 3;
    in.fls_start = clock == 0;
    if (clock >= 2 && clock < 12) {
      in.pair_valid  = 1;
      in.pair_angle  = 100;
      in.pair_format = WSC_FMT_QPSK;
      in.pair_epoch  = 3;
    }
    wsc_fls_step(stage, &in, &out);
    if (clock == 0) {
      CHECK_EQ("idle before start", out.fls_busy, 0);
    }
    if (clock == 1) {
      CHECK_EQ("busy after start", out.fls_busy, 1);
    }
    if (clock == 7) {
      CHECK_EQ("no pair counted before clock 7", wsc_fls_count(stage), 1);
    }
    if (clock == 14) {
      CHECK_EQ("eight pairs", wsc_fls_count(stage), 8);
      CHECK_EQ("sum of offset 0", wsc_fls_sum(stage, 0), 80000);
    }
    if (out.fls_done) {
      done_at = clock;
      CHECK_EQ("best offset", out.fls_best, 14);
      CHECK_EQ("rotated", out.fls_rotated, 1);
      CHECK_EQ("rotation request", out.rot_req_valid, 1);
      CHECK_EQ("rotation angle", out.rot_req_angle, 112);
      CHECK_EQ("rotation epoch", out.rot_req_epoch, 3);
      CHECK_EQ("not busy at done", out.fls_busy, 0);
    }
    if (clock == done_at + 1 && done_at >= 0) {
      CHECK_EQ("done one clock", out.fls_done, 0);
      CHECK_EQ("best held", out.fls_best, 14);
    }
  }
  CHECK_EQ("done at t + 8 after the 8th pair", done_at, 23);

  /* A new accumulator epoch restarts the sums */
  for (clock = 0; clock < 12; clock++) {
    fls_inputs(&in, WSC_FMT_QPSK, 100, 1);
    in.acc_epoch = clock < 8 ? 3 : 4;
    in.fls_start = clock == 0;
    in.pair_valid  = 1;
    in.pair_angle  = 100;
    in.pair_format = WSC_FMT_QPSK;
    in.pair_epoch  = 3;
    wsc_fls_step(stage, &in, &out);
  }
  CHECK_EQ("restart clears the count", wsc_fls_count(stage), 0);
  CHECK_EQ("restart keeps the result", out.fls_best, 14);

  /* The first pair of a new format restarts the sums in that format: four
   * QPSK pairs from clock 2 are counted, the 16-QAM pair held at clock 6
   * restarts at its squares (clock 11) and is not counted, and eight more
   * 16-QAM pairs end the search in 16-QAM */
  done_at = -1;
  for (clock = 0; clock < 40; clock++) {
    fls_inputs(&in, WSC_FMT_QPSK, 8, 1);
    in.acc_epoch = 5;
    in.fls_start = clock == 0;
    if (clock >= 2 && clock < 15) {
      in.pair_valid  = 1;
      in.pair_angle  = 100;
      in.pair_format = clock < 6 ? WSC_FMT_QPSK : WSC_FMT_QAM16;
      in.pair_epoch  = 5;
    }
    wsc_fls_step(stage, &in, &out);
    if (clock == 10) {
      CHECK_EQ("QPSK pairs counted before the new format", wsc_fls_count(stage), 4);
    }
    if (clock == 11) {
      CHECK_EQ("new format restarts the count", wsc_fls_count(stage), 0);
    }
    if (out.fls_done) {
      done_at = clock;
      CHECK_EQ("search ends in the new format", out.rot_req_angle, out.fls_best * 4);
    }
  }
  CHECK_EQ("done K pairs after the restart", done_at, 28);

  /* K = 0 picks at once with no rotation, with no pair in flight */
  for (clock = 0; clock < 8; clock++) {
    fls_inputs(&in, WSC_FMT_QAM16, 0, 0);
    wsc_fls_step(stage, &in, &out);
  }
  for (clock = 0; clock < 10; clock++) {
    fls_inputs(&in, WSC_FMT_QAM16, 0, 0);
    in.fls_start = clock == 0;
    wsc_fls_step(stage, &in, &out);
    if (clock == 9) {
      CHECK_EQ("K = 0 done at start + 9", out.fls_done, 1);
      CHECK_EQ("K = 0 best", out.fls_best, 0);
      CHECK_EQ("K = 0 no rotation", out.rot_req_valid, 0);
    }
  }
  wsc_fls_free(stage);
}

static void test_dd(void)
{
  wsc_dd_t *stage = wsc_dd_new(16);
  wsc_dd_in_t in;
  wsc_dd_out_t out;
  wsc_cplx_t x;
  wsc_cplx_t e;
  int clock;

  CHECK_EQ("qpsk level 1", wsc_dd_decision(WSC_FMT_QPSK, 1, 16).re, 91);
  CHECK_EQ("qpsk level 0", wsc_dd_decision(WSC_FMT_QPSK, 0, 16).re, -91);
  CHECK_EQ("16-QAM level 3", wsc_dd_decision(WSC_FMT_QAM16, 3, 16).re, 121);
  CHECK_EQ("16-QAM level 2", wsc_dd_decision(WSC_FMT_QAM16, 2, 16).re, 40);
  CHECK_EQ("64-QAM level 7", wsc_dd_decision(WSC_FMT_QAM64, 7, 16).re, 138);
  CHECK_EQ("sine at phase 16", wsc_dd_decision(WSC_FMT_QAM64, 7, 16).im, 0);
  /* 128*3/sqrt(10)*sin(-pi/4) = -85.86 */
  CHECK_EQ("16-QAM sine at -pi/4", wsc_dd_decision(WSC_FMT_QAM16, 3, 0).im, -86);
  x.re = 100;
  x.im = -80;
  e = wsc_dd_symbol(WSC_FMT_QPSK, 1, 0, 16, x);
  CHECK_EQ("dd error re", e.re, -9);
  CHECK_EQ("dd error im", e.im, -11);
  x.re = -2047;
  x.im = 2047;
  e = wsc_dd_symbol(WSC_FMT_QAM64, 7, 0, 16, x);
  CHECK_EQ("dd error saturates", e.re, 2047);
  CHECK_EQ("dd error saturates im", e.im, -2047);

  if (stage == NULL) {
    CHECK_EQ("dd stage", 0, 1);
    return;
  }
  for (clock = 0; clock < 12; clock++) {
    memset(&in, 0, sizeof(in));
    in.rst_n = 1;
    in.sel_slot[0] = 3;
    if (clock == 0) {
      in.x_valid = 1;
      in.x_tag.format = WSC_FMT_QPSK;
      in.x_tag.epoch = 7;
      in.x[0][3].re = 100;
      in.x[0][3].im = -80;
    }
    if (clock == 6) {
      in.short_valid = 1;
      in.short_phase = 16;
      in.short_dec[16][0][0] = 1;
      in.short_dec[5][0][0] = 3 << 3;
    }
    wsc_dd_step(stage, &in, &out);
    if (clock == 8) {
      CHECK_EQ("dd not before 9", out.dd_valid, 0);
    }
    if (clock == 9) {
      CHECK_EQ("dd valid at 9", out.dd_valid, 1);
      CHECK_EQ("dd epoch", out.dd_epoch, 7);
      CHECK_EQ("dd slot 0 re", out.dd_err[0][0].re, -9);
      CHECK_EQ("dd slot 0 im", out.dd_err[0][0].im, -11);
    }
  }
  wsc_dd_free(stage);
}

/* DPC row term and the error source switch in the gradient engine */
static void grad_idle_inputs(wsc_grad_in_t *in, int symbols)
{
  memset(in, 0, sizeof(*in));
  in->rst_n = 1;
  wsc_cfg_reset(&in->cfg, symbols);
  in->cfg.mu_cma = 10;
  in->cfg.leak = 0;
  in->cfg.mu_dpc = 6;
  in->cfg.mu_dd = 8;
  in->adapt = 1;
  in->err_mode = WSC_ADAPT_ERR_CMA_QAM;
}

static void test_grad_dpc_and_source(void)
{
  wsc_grad_t *stage = wsc_grad_new(16, 11);
  wsc_grad_in_t in;
  wsc_grad_out_t out;
  wsc_cplx_t acc;
  int clock;

  if (stage == NULL) {
    CHECK_EQ("grad stage", 0, 1);
    return;
  }
  CHECK_EQ("dpc term", wsc_dpc_row_term(100, 1 << 24, 6), 25600);
  CHECK_EQ("dpc term floor of a", wsc_dpc_row_term(1, -1, 0), -1);
  CHECK_EQ("dpc term saturates", wsc_dpc_row_term(-8160, -(1 << 25) + 1, 0), (1 << 25) - 1);

  /* dphi = 100 held at clock 9, written at the end of 12 */
  for (clock = 0; clock < 16; clock++) {
    grad_idle_inputs(&in, 16);
    in.dpc_en = 1;
    if (clock == 9) {
      in.dpc_valid = 1;
      in.dpc_phase = 100;
    }
    wsc_grad_step(stage, &in, &out);
    acc = wsc_grad_acc(stage, 0, 0, 5);
    if (clock == 11) {
      CHECK_EQ("dpc not before 12", acc.im, 0);
    }
    if (clock == 12) {
      CHECK_EQ("dpc row 0 turns by -j", acc.im, -25600);
      CHECK_EQ("dpc row 0 re", acc.re, 1 << 24);
      CHECK_EQ("dpc row 1 turns by +j", wsc_grad_acc(stage, 1, 1, 5).im, 25600);
      CHECK_EQ("dpc off-centre tap", wsc_grad_acc(stage, 0, 0, 4).im, 0);
    }
  }

  /* dpc_en low drops the value */
  for (clock = 0; clock < 6; clock++) {
    grad_idle_inputs(&in, 16);
    in.dpc_valid = clock == 0;
    in.dpc_phase = 100;
    wsc_grad_step(stage, &in, &out);
  }
  CHECK_EQ("dpc_en low", wsc_grad_acc(stage, 0, 0, 5).im, -25600);

  /* A block with R at clock 5 - BUTTERFLY_LAT is at the butterfly output at
   * 5, its blind errors are held at 13 and its DD errors at 14. After a
   * switch to ERR_DD selected in clock 12, the DD products of clock 13 are
   * dropped, and the blind errors of clock 13 come from a source not
   * chosen. */
  for (clock = 5 - WSC_BUTTERFLY_LAT; clock < 22; clock++) {
    grad_idle_inputs(&in, 16);
    in.err_mode = clock >= 12 ? WSC_ADAPT_ERR_DD : WSC_ADAPT_ERR_CMA_QAM;
    if (clock == 5 - WSC_BUTTERFLY_LAT) {
      in.r_valid = 1;
      in.r[0][1].re = 10;
    }
    if (clock >= 12 && clock <= 14) {
      in.dd_valid = 1;
      in.dd_err[0][0].re = 64;
    }
    if (clock == 13) {
      in.e_valid = 1;
      in.e[0][0].re = 64;
    }
    wsc_grad_step(stage, &in, &out);
    if (clock == 17) {
      CHECK_EQ("dd not written before 18", wsc_grad_acc(stage, 0, 0, 0).re, 0);
    }
  }
  acc = wsc_grad_acc(stage, 0, 0, 0);
  /* Only the DD errors of clock 14 count, with MU_DD 8: 64*10*2^4 */
  CHECK_EQ("dd after switch, R of the block", acc.re, 10240);
  CHECK_EQ("DD update of clock 13 dropped", wsc_grad_updates(stage), 2);
  wsc_grad_free(stage);

  /* Leakage from the out-of-band mode of the accumulators seven clocks
   * before each update: a load of L = 2^20 on the centre tap at clock 0, leak 1 and
   * zero errors held from clock 5 give updates at the end of 9, 10, ... The
   * projection is 252 L, its level 252 L / 2^18 = 1008, and tap t drains
   * C(10, t) * 1008 / 2 with the sign of (-1)^(t-5), so the centre falls by
   * 127008, taps 4 and 0 rise by 105840 and 504 in every update up
   * to the end of 16, the last that still takes the loaded set, and the sum
   * of the taps stays L */
  stage = wsc_grad_new(16, 11);
  if (stage == NULL) {
    CHECK_EQ("grad stage", 0, 1);
    return;
  }
  for (clock = 0; clock < 17; clock++) {
    grad_idle_inputs(&in, 16);
    in.cfg.leak = 1;
    if (clock == 0) {
      in.op_load = 1;
      in.stage[0][0][5].re = 64;
    }
    if (clock >= 5) {
      in.e_valid = 1;
      in.e_epoch = 1;
    }
    wsc_grad_step(stage, &in, &out);
    if (clock == 8) {
      CHECK_EQ("leak not before the first update", wsc_grad_acc(stage, 0, 0, 5).re, 1 << 20);
    }
    if (clock >= 9) {
      int64_t sum = 0;
      int     t;
      for (t = 0; t < 11; t++) {
        sum += wsc_grad_acc(stage, 0, 0, t).re;
      }
      CHECK_EQ("leak of the centre tap", wsc_grad_acc(stage, 0, 0, 5).re,
               (1 << 20) - 127008 * (clock - 8));
      CHECK_EQ("leak of the tap beside the centre", wsc_grad_acc(stage, 0, 0, 4).re,
               105840 * (clock - 8));
      CHECK_EQ("leak of the first tap", wsc_grad_acc(stage, 0, 0, 0).re, 504 * (clock - 8));
      CHECK_EQ("leakage keeps the tap sum", sum, 1 << 20);
      CHECK_EQ("no leak into the other column", wsc_grad_acc(stage, 0, 1, 5).re, 0);
    }
  }
  CHECK_EQ("an update in every clock from 9", wsc_grad_updates(stage), 8);
  wsc_grad_free(stage);

  /* The gain shift is taken three clocks before the update: errors held at
   * 13 are written at the end of 17 with the MU_CMA of clock 14 */
  stage = wsc_grad_new(16, 11);
  if (stage == NULL) {
    CHECK_EQ("grad stage", 0, 1);
    return;
  }
  for (clock = 5 - WSC_BUTTERFLY_LAT; clock < 18; clock++) {
    grad_idle_inputs(&in, 16);
    in.cfg.mu_cma = clock <= 14 ? 12 : 2;
    if (clock == 5 - WSC_BUTTERFLY_LAT) {
      in.r_valid = 1;
      in.r[0][1].re = 10;
    }
    if (clock == 13) {
      in.e_valid = 1;
      in.e[0][0].re = 64;
    }
    wsc_grad_step(stage, &in, &out);
    if (clock == 16) {
      CHECK_EQ("gain shift update not before 17", wsc_grad_acc(stage, 0, 0, 0).re, 0);
    }
  }
  CHECK_EQ("gain shift of three clocks before the update", wsc_grad_acc(stage, 0, 0, 0).re, 640);
  wsc_grad_free(stage);
}

int main(void)
{
  test_arithmetic();
  test_tables();
  test_demap();
  test_blind_error();
  test_gradient();
  test_rotation_timing();
  test_blind_modes();
  test_dpc_cordic();
  test_dpc_tables();
  test_blind_stage();
  test_fls();
  test_dd();
  test_grad_dpc_and_source();
  test_butterfly();
  test_delay_reports();
  test_carrier();
  test_latency_and_zero_block(16, 11, 34);
  test_latency_and_zero_block(4, 7, 37);
  test_registers();
  test_commit();
  test_load_timing();
  test_agc();
  test_los();
  test_soft_reset();
  test_seq_init_los();
  test_dpi();
  test_ctrl_sequencer();
  test_ctrl_requests();
  test_ctrl_frames();
  test_ctrl_lanes();
  test_ctrl_monitors();
  test_ctrl_singularity();
  test_pilot();

  printf("%d checks, %d failures\n", checks, failures);
  return failures == 0 ? 0 : 1;
}
