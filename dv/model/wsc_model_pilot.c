/* =============================================================================
 * wsc_model_pilot.c: pilot unit stage model
 * ============================================================================= */

#include <stdlib.h>
#include <string.h>

#include "wsc_model_arith.h"
#include "wsc_model_pilot.h"

#define FRAME_PILOTS  64
#define SYNC_LAST     7
#define NUMBER_FIRST  8
#define NUMBER_LAST   15
#define HISTORY       9
#define POSITIONS     32

/* Least operand as[o] of a passing output per format: round(k * 14 * c) with
 * the nominal corner c = 128 * (m - 1) / sqrt(E) and k = 1/2, 11/16, 13/16 */
static const int amplitude_limit[3] = {634, 1169, 1573};

/* =============================================================================
 * Pilot table
 * ============================================================================= */

static int pilot_table[WSC_NUM_POL][FRAME_PILOTS];
static int sync_word[WSC_NUM_POL];
static int table_ready;

static void table_build(void)
{
  static const unsigned start[WSC_NUM_POL] = {0x1FFu, 0x0B5u};
  int p;
  int j;
  int i;

  for (p = 0; p < WSC_NUM_POL; p++) {
    unsigned state = start[p];
    for (j = 0; j < FRAME_PILOTS; j++) {
      int value = 0;
      for (i = 0; i < 2; i++) {
        unsigned bit = ((state >> 8) ^ (state >> 4)) & 1u;
        state        = ((state << 1) | bit) & 0x1FFu;
        value        = (value << 1) | (int)bit;
      }
      pilot_table[p][j] = value;
    }
    sync_word[p] = 0;
    for (i = 0; i <= SYNC_LAST; i++) {
      int prev = pilot_table[p][(i + FRAME_PILOTS - 1) % FRAME_PILOTS];
      sync_word[p] |= ((pilot_table[p][i] - prev) & 3) << (2 * i);
    }
  }
  table_ready = 1;
}

int wsc_pilot_quadrant_of(int pol, int pilot)
{
  if (!table_ready) {
    table_build();
  }
  return pilot_table[pol & 1][pilot & 63];
}

int wsc_pilot_sync_word(int pol)
{
  if (!table_ready) {
    table_build();
  }
  return sync_word[pol & 1];
}

/* =============================================================================
 * State
 * ============================================================================= */

/* Work of step P on one block, read by the later steps */
typedef struct {
  int valid;
  int r;
  int epoch;
  wsc_delay_t delay;
  /* Formats of symbol 0, of the symbol before the pilot, of the pilot and
   * of symbol S - 1 */
  int format_first;
  int format_before;
  int format_pilot;
  int format_last;
  int pilot_k;
  /* Sync-word matches of the updated candidates, [word][lane][k] */
  int match[WSC_NUM_POL][WSC_NUM_POL][WSC_MAX_SYMBOLS];
  /* Frame check */
  int locked;
  int restart;
  int frame_start;
  int resolved;
  int known;
  int d[WSC_NUM_POL];
  int s[WSC_NUM_POL];
  int errors;
} prec_t;

/* Window result on its way through J3 to J6 */
typedef struct {
  int       valid;
  int       clear;
  int       e;
  int       ds[WSC_NUM_POL];
  int       as[WSC_NUM_POL];
  long long cross_first;
  long long cross_second;
  long long dot_span;
  long long dot_diff;
  long long cross;
  long long dot;
  long long scale;
  long long excess;
  long long limit;
  int       err_bad;
  int       amplitude_bad;
  int       format;
} jrec_t;

typedef struct {
  int lock;
  int p7;
  int kind;
  int swap;
  int n;
  int b;
} hunt_t;

struct wsc_pilot {
  int             symbols;

  /* Registers seen by the outputs */
  wsc_pilot_out_t held;

  /* Step P */
  int             r;
  int             hist[WSC_NUM_POL][POSITIONS][HISTORY];
  hunt_t          hunt_p;
  int             prev_lock;
  int             prev_swap;
  /* Delay changes of the valid blocks worked in P in the last three clocks */
  int             change_line[3];
  int             moved_r;
  int             corr[WSC_NUM_POL];
  int             resolved[WSC_NUM_POL];
  int             run_value[WSC_NUM_POL];
  int             run_length[WSC_NUM_POL];
  int             slip_value;
  int             slip_length;
  int             dec_ok;
  int             word;
  int             last_q[WSC_NUM_POL];
  int             word_prev;
  int             prev_ok;
  int             number_valid;
  int             frame_num;
  prec_t          rec[2];

  /* Hunt */
  hunt_t          hunt;
  int             last_index[WSC_NUM_POL][WSC_NUM_POL];
  int             last_set[WSC_NUM_POL][WSC_NUM_POL];
  int             lane_age[WSC_NUM_POL][WSC_NUM_POL];
  int             dup_count;
  int             dup_age;

  /* Lane trackers and skew report */
  int             lane_pos[WSC_NUM_POL];
  int             lane_word[WSC_NUM_POL];
  int             lane_count[WSC_NUM_POL];
  int             lane_seen[WSC_NUM_POL];
  int             skew_valid;
  int             skew;
  int             skew_epoch;

  /* Frame check */
  int             win_complete;
  int             win_format;
  int             win_ds[WSC_NUM_POL];
  int             win_as[WSC_NUM_POL];
  int             win_e;
  jrec_t          j3;
  jrec_t          j4;
  jrec_t          j5;
  jrec_t          j6;
  jrec_t          j7;
  int             wrong_data;
  int             phase_ok;
};

static int at_least_one(int x)
{
  return x >= 1 ? x : 1;
}

static int quadrant(wsc_cplx_t z)
{
  int neg_re = z.re < 0;
  int neg_im = z.im < 0;

  if (!neg_re && !neg_im) {
    return 0;
  }
  if (neg_re && !neg_im) {
    return 1;
  }
  if (neg_re && neg_im) {
    return 2;
  }
  return 3;
}

static wsc_cplx_t rot(wsc_cplx_t z, int n)
{
  wsc_cplx_t o;

  switch (n & 3) {
    case 1:
      o.re = -z.im;
      o.im = z.re;
      break;
    case 2:
      o.re = -z.re;
      o.im = -z.im;
      break;
    case 3:
      o.re = z.im;
      o.im = -z.re;
      break;
    default:
      o = z;
      break;
  }
  return o;
}

static void ages_reset(wsc_pilot_t *u)
{
  int nb = WSC_FRAME_SYMBOLS / u->symbols;
  int w;
  int l;

  for (w = 0; w < WSC_NUM_POL; w++) {
    for (l = 0; l < WSC_NUM_POL; l++) {
      u->lane_age[w][l] = nb;
    }
  }
  u->dup_age = nb + 2;
}

static void pilot_clear(wsc_pilot_t *u)
{
  int symbols = u->symbols;

  memset(u, 0, sizeof(*u));
  u->symbols = symbols;
  u->moved_r = -1;
  ages_reset(u);
}

wsc_pilot_t *wsc_pilot_new(int symbols)
{
  wsc_pilot_t *u = (wsc_pilot_t *)calloc(1, sizeof(wsc_pilot_t));

  if (!table_ready) {
    table_build();
  }
  if (u != NULL) {
    u->symbols = symbols;
    u->moved_r = -1;
    ages_reset(u);
  }
  return u;
}

void wsc_pilot_free(wsc_pilot_t *stage)
{
  free(stage);
}

void wsc_pilot_held(const wsc_pilot_t *stage, wsc_pilot_out_t *out)
{
  *out = stage->held;
}

int wsc_pilot_probe(const wsc_pilot_t *stage, int item)
{
  switch (item) {
    case WSC_PILOT_PROBE_R:       return stage->r;
    case WSC_PILOT_PROBE_TRACK_0: return stage->lane_pos[0];
    case WSC_PILOT_PROBE_TRACK_1: return stage->lane_pos[1];
    case WSC_PILOT_PROBE_COUNT_0: return stage->lane_count[0];
    case WSC_PILOT_PROBE_COUNT_1: return stage->lane_count[1];
    case WSC_PILOT_PROBE_MOVED:   return stage->moved_r;
    default:                      return 0;
  }
}

/* =============================================================================
 * Hunt (H2 and H3 of a block worked in step P two clocks ago)
 * ============================================================================= */

static void hunt_step(wsc_pilot_t *u, const prec_t *rec, const wsc_cfg_t *cfg,
                      wsc_pilot_events_t *events)
{
  hunt_t *h      = &u->hunt;
  int S          = u->symbols;
  int base       = rec->r & (POSITIONS - 1);
  int period     = (rec->r >> 5) & 63;
  int expected;
  int k7;
  int hit_kind[WSC_MAX_SYMBOLS];
  int lane_hit[WSC_NUM_POL][WSC_NUM_POL];
  int lock_dropped;
  int dup;
  int k;
  int w;
  int l;

  /* Move by the delay report: an unknown change clears the hunt, a shift
   * moves every position of its lane */
  lock_dropped = 0;
  if (rec->delay.op) {
    u->lane_seen[0] = 0;
    u->lane_seen[1] = 0;
    if (rec->delay.unknown) {
      if (h->lock) {
        events->unlock = 1;
        lock_dropped   = 1;
      }
      memset(h, 0, sizeof(*h));
      memset(u->lane_pos, 0, sizeof(u->lane_pos));
      memset(u->lane_word, 0, sizeof(u->lane_word));
      memset(u->lane_count, 0, sizeof(u->lane_count));
      memset(u->last_index, 0, sizeof(u->last_index));
      memset(u->last_set, 0, sizeof(u->last_set));
      u->dup_count  = 0;
      u->skew_valid = 0;
      u->skew       = 0;
      u->skew_epoch = 0;
      ages_reset(u);
    } else {
      int lock_before = h->lock;
      int k0          = rec->delay.shift[0];
      int k1          = rec->delay.shift[1];
      for (l = 0; l < WSC_NUM_POL; l++) {
        if (u->lane_count[l] > 0) {
          u->lane_pos[l] = (u->lane_pos[l] + rec->delay.shift[l]) & 2047;
        }
        for (w = 0; w < WSC_NUM_POL; w++) {
          if (u->last_set[w][l]) {
            u->last_index[w][l] = (u->last_index[w][l] + rec->delay.shift[l]) & 2047;
          }
        }
      }
      if (h->lock || h->n > 0) {
        if (k0 == k1) {
          h->p7 = (h->p7 + k0) & 2047;
        } else {
          if (h->lock) {
            events->unlock = 1;
            lock_dropped   = 1;
          }
          h->lock = 0;
          h->swap = 0;
          h->n    = 0;
          h->b    = 0;
        }
      }
      if (!lock_before && u->lane_count[0] > 0 && u->lane_count[1] > 0 &&
          u->lane_word[0] != u->lane_word[1] && u->lane_pos[0] == u->lane_pos[1] &&
          (k0 != 0 || k1 != 0)) {
        h->p7   = u->lane_pos[0];
        h->kind = u->lane_word[0];
        h->n    = u->lane_count[0] < u->lane_count[1] ? u->lane_count[0] : u->lane_count[1];
      }
    }
  }
  expected = period == ((h->p7 >> 5) & 63) && ((h->p7 & 31) & ~(S - 1)) == base;
  k7       = h->p7 & (S - 1);

  /* Pair hits: 1 normal, 2 swapped */
  for (k = 0; k < S; k++) {
    hit_kind[k] = 0;
    if (rec->match[0][0][k] && rec->match[1][1][k]) {
      hit_kind[k] = 1;
    } else if (rec->match[1][0][k] && rec->match[0][1][k]) {
      hit_kind[k] = 2;
    }
  }

  /* A block whose move dropped lock leaves the hunt state as it is */
  if (!lock_dropped && !h->lock) {
    if (h->n > 0 && expected) {
      h->n = hit_kind[k7] == h->kind + 1 ? (h->n + 1 > 7 ? 7 : h->n + 1) : 0;
    }
    if (h->n == 0) {
      for (k = 0; k < S; k++) {
        if (hit_kind[k] != 0) {
          h->p7   = (period << 5) | (base + k);
          h->kind = hit_kind[k] - 1;
          h->n    = 1;
          break;
        }
      }
    }
    if (h->n >= at_least_one(cfg->pilot_lock_frames)) {
      h->lock      = 1;
      h->swap      = h->kind;
      h->b         = 0;
      events->lock = 1;
    }
  } else if (!lock_dropped && expected) {
    if (hit_kind[k7] != 0) {
      h->b    = 0;
      h->swap = hit_kind[k7] - 1;
    } else if (h->b + 1 >= at_least_one(cfg->pilot_unlock_frames)) {
      h->lock        = 0;
      h->swap        = 0;
      h->n           = 0;
      h->b           = 0;
      events->unlock = 1;
    } else {
      h->b++;
    }
  }

  /* Lane trackers and the skew report */
  for (l = 0; l < WSC_NUM_POL; l++) {
    int lane_expected = period == ((u->lane_pos[l] >> 5) & 63) &&
                        ((u->lane_pos[l] & 31) & ~(S - 1)) == base;
    if (u->lane_count[l] > 0 && lane_expected) {
      int kl = u->lane_pos[l] & (S - 1);
      if (rec->match[u->lane_word[l]][l][kl]) {
        u->lane_count[l] = u->lane_count[l] + 1 > 7 ? 7 : u->lane_count[l] + 1;
        u->lane_seen[l]  = 1;
      } else {
        u->lane_count[l] = 0;
      }
    }
    if (u->lane_count[l] == 0) {
      for (k = 0; k < S; k++) {
        if (rec->match[0][l][k] || rec->match[1][l][k]) {
          u->lane_pos[l]   = (period << 5) | (base + k);
          u->lane_word[l]  = rec->match[1][l][k] ? 1 : 0;
          u->lane_count[l] = 1;
          u->lane_seen[l]  = 1;
          break;
        }
      }
    }
  }
  {
    int d = (u->lane_pos[1] - u->lane_pos[0]) & 2047;
    int lock_min = at_least_one(cfg->pilot_lock_frames);
    if (d >= 1024) {
      d -= 2048;
    }
    u->skew_valid = !h->lock && u->lane_seen[0] && u->lane_seen[1] &&
                    u->lane_count[0] >= lock_min && u->lane_count[1] >= lock_min &&
                    u->lane_word[0] != u->lane_word[1] && d != 0 && d >= -16 && d <= 15;
    u->skew       = u->skew_valid ? d : 0;
    u->skew_epoch = rec->epoch;
  }

  /* Duplicate sync word: a lane hit repeats the lane's last match index */
  {
    int nb = WSC_FRAME_SYMBOLS / S;
    int any[WSC_NUM_POL][WSC_NUM_POL];
    int lowest[WSC_NUM_POL][WSC_NUM_POL];
    for (w = 0; w < WSC_NUM_POL; w++) {
      for (l = 0; l < WSC_NUM_POL; l++) {
        any[w][l]      = 0;
        lowest[w][l]   = 0;
        lane_hit[w][l] = 0;
        for (k = S - 1; k >= 0; k--) {
          if (rec->match[w][l][k]) {
            int index = (period << 5) | (base + k);
            any[w][l]    = 1;
            lowest[w][l] = index;
            if (u->last_set[w][l] && index == u->last_index[w][l]) {
              lane_hit[w][l] = 1;
            }
          }
        }
      }
    }
    dup = 0;
    for (w = 0; w < WSC_NUM_POL; w++) {
      if ((lane_hit[w][0] && lane_hit[w][1]) || (lane_hit[w][1] && u->lane_age[w][0] < nb / 2) ||
          (lane_hit[w][0] && u->lane_age[w][1] < nb / 2 - 1)) {
        dup = 1;
      }
    }
    for (w = 0; w < WSC_NUM_POL; w++) {
      for (l = 0; l < WSC_NUM_POL; l++) {
        /* A repeating hit keeps its index against stray matches */
        if (any[w][l] && u->lane_age[w][l] == nb) {
          u->last_index[w][l] = lowest[w][l];
          u->last_set[w][l]   = 1;
        }
        u->lane_age[w][l] = lane_hit[w][l] ? 0 : (u->lane_age[w][l] + 1 > nb ? nb : u->lane_age[w][l] + 1);
      }
    }
    if (dup) {
      if (u->dup_age >= nb - 2 && u->dup_age <= nb) {
        u->dup_count = u->dup_count + 1 > 7 ? 7 : u->dup_count + 1;
      } else {
        u->dup_count = 1;
      }
      if (u->dup_count >= at_least_one(cfg->pilot_dup_frames)) {
        events->duplicate = 1;
        u->dup_count      = 0;
      }
      u->dup_age = 0;
    } else {
      u->dup_age = u->dup_age + 1 > nb + 2 ? nb + 2 : u->dup_age + 1;
    }
  }
}

/* =============================================================================
 * Frame check J2 of a block worked in step P two clocks ago
 * ============================================================================= */

static void window_clear(wsc_pilot_t *u)
{
  int o;

  u->win_e = 0;
  for (o = 0; o < WSC_NUM_POL; o++) {
    u->win_ds[o] = 0;
    u->win_as[o] = 0;
  }
}

static void window_step(wsc_pilot_t *u, const prec_t *rec, jrec_t *j3)
{
  int o;

  memset(j3, 0, sizeof(*j3));

  /* Restart, or a block without lock */
  if (rec->restart || !rec->locked) {
    u->win_complete = 0;
    window_clear(u);
    j3->clear = 1;
  }

  /* A symbol of another format */
  if (!rec->frame_start &&
      (rec->format_first != u->win_format || rec->format_last != u->win_format)) {
    u->win_complete = 0;
  }

  /* Frame start: judge the window, start the next one */
  if (rec->locked && rec->frame_start) {
    int before_same = rec->pilot_k == 0 ||
                      (rec->format_first == u->win_format && rec->format_before == u->win_format);
    if (u->win_complete && before_same) {
      j3->valid  = 1;
      j3->e      = u->win_e;
      j3->format = u->win_format;
      for (o = 0; o < WSC_NUM_POL; o++) {
        j3->ds[o] = u->win_ds[o];
        j3->as[o] = u->win_as[o];
      }
    }
    window_clear(u);
    u->win_format   = rec->format_pilot;
    u->win_complete = rec->resolved && rec->format_last == rec->format_pilot;
  }

  /* The block's own pilot */
  if (rec->locked && rec->known) {
    for (o = 0; o < WSC_NUM_POL; o++) {
      u->win_ds[o] += rec->d[o];
      u->win_as[o] += rec->s[o];
    }
    u->win_e += rec->errors;
    if (u->win_e > 127) {
      u->win_e = 127;
    }
  }
  u->win_format = rec->format_last;
}

/* =============================================================================
 * Step P
 * ============================================================================= */

/* Histories of a lane moved by k symbols; a delay of k > 0 repeats the last
 * k symbols, so their histories drop the entry that comes again */
static void histories_move(wsc_pilot_t *u, const wsc_delay_t *delay)
{
  int moved[POSITIONS][HISTORY];
  int l;
  int c;
  int i;

  if (delay->unknown) {
    memset(u->hist, 0, sizeof(u->hist));
    return;
  }
  for (l = 0; l < WSC_NUM_POL; l++) {
    int k = delay->shift[l];
    if (k == 0) {
      continue;
    }
    for (c = 0; c < POSITIONS; c++) {
      memcpy(moved[(c + k) & (POSITIONS - 1)], u->hist[l][c], sizeof(moved[0]));
    }
    memcpy(u->hist[l], moved, sizeof(moved));
    for (i = 0; i < k; i++) {
      int *h = u->hist[l][(u->r + i) & (POSITIONS - 1)];
      memmove(h + 1, h, sizeof(int) * (HISTORY - 1));
      h[0] = 0;
    }
  }
}

static int known_pilot(int j)
{
  return j <= SYNC_LAST || j > NUMBER_LAST;
}

static void pilot_step(wsc_pilot_t *u, const wsc_pilot_in_t *in, wsc_pilot_out_t *next,
                       prec_t *rec)
{
  const hunt_t *hp = &u->hunt_p;
  int S            = u->symbols;
  int slip_len     = at_least_one(in->cfg.pilot_slip_pilots);
  int swap         = hp->lock ? hp->swap : 0;
  int base         = u->r & (POSITIONS - 1);
  int has_pilot;
  int kp           = hp->p7 & (S - 1);
  int j            = 0;
  int q[WSC_NUM_POL];
  int corr_before[WSC_NUM_POL];
  int res_before[WSC_NUM_POL];
  int k;
  int o;
  int l;

  memset(rec, 0, sizeof(*rec));
  rec->valid    = 1;
  rec->r        = u->r;
  rec->epoch    = in->z_tag.epoch & (WSC_EPOCH_MODULO - 1);
  rec->delay    = in->z_tag.delay;
  rec->format_first  = wsc_symbol_format(&in->z_tag, 0);
  rec->format_last   = wsc_symbol_format(&in->z_tag, S - 1);
  rec->format_pilot  = wsc_symbol_format(&in->z_tag, kp);
  rec->format_before = wsc_symbol_format(&in->z_tag, kp > 0 ? kp - 1 : 0);
  rec->pilot_k       = kp;

  /* Histories follow the delay report before the block shifts in */
  if (in->z_tag.delay.op) {
    histories_move(u, &in->z_tag.delay);
  }
  if (wsc_delay_change(in->z_tag.delay) && !in->z_tag.delay.unknown) {
    u->moved_r = u->r;
  }

  /* Hunt histories and sync-word matches of the updated candidates */
  for (k = 0; k < S; k++) {
    int c = base + k;
    for (l = 0; l < WSC_NUM_POL; l++) {
      int *h = u->hist[l][c];
      int word = 0;
      int i;
      memmove(h, h + 1, sizeof(int) * (HISTORY - 1));
      h[HISTORY - 1] = quadrant(in->z[l][k]);
      for (i = 0; i < HISTORY - 1; i++) {
        word |= ((h[i + 1] - h[i]) & 3) << (2 * i);
      }
      rec->match[0][l][k] = word == sync_word[0];
      rec->match[1][l][k] = word == sync_word[1];
    }
  }

  /* Block exchanged, tag passed */
  next->zp_valid = 1;
  next->zp_tag   = in->z_tag;
  for (o = 0; o < WSC_NUM_POL; o++) {
    for (k = 0; k < S; k++) {
      next->zp[o][k] = in->z[o ^ swap][k];
    }
  }
  rec->locked = hp->lock;

  if (hp->lock) {
    /* Restart at a new epoch, lock or swap */
    int swap_changed = hp->swap != u->prev_swap;
    if (in->z_tag.delay.op || hp->lock != u->prev_lock || swap_changed) {
      rec->restart = 1;
      for (o = 0; o < WSC_NUM_POL; o++) {
        u->resolved[o]   = 0;
        u->run_length[o] = 0;
      }
      u->slip_length = 0;
      if (swap_changed) {
        int t      = u->corr[0];
        u->corr[0] = u->corr[1];
        u->corr[1] = t;
        u->dec_ok  = 0;
        u->word    = 0;
        u->last_q[0]    = 0;
        u->last_q[1]    = 0;
        u->word_prev    = 0;
        u->prev_ok      = 0;
      }
    }
  }
  u->prev_lock  = hp->lock;
  u->prev_swap  = hp->lock ? hp->swap : 0;

  for (o = 0; o < WSC_NUM_POL; o++) {
    corr_before[o] = u->corr[o];
    res_before[o]  = u->resolved[o];
  }
  rec->resolved = u->resolved[0] && u->resolved[1];

  has_pilot = hp->lock && (hp->p7 & 31 & ~(S - 1)) == base;
  if (!hp->lock) {
    /* Without lock the block passes unchanged */
    next->zp_tag.frame_start = in->z_tag.frame_start;
    next->status.frame_num   = u->frame_num;
    return;
  }

  next->zp_tag.frame_start = 0;
  if (has_pilot) {
    j = ((((u->r >> 5) & 63) - ((hp->p7 >> 5) & 63) + SYNC_LAST) % FRAME_PILOTS + FRAME_PILOTS) %
        FRAME_PILOTS;
    for (o = 0; o < WSC_NUM_POL; o++) {
      q[o]                  = quadrant(next->zp[o][kp]);
      next->zp_pilot[o][kp] = 1;
    }
    if (j == 0) {
      next->zp_tag.frame_start = 1;
      rec->frame_start         = 1;

      /* Frame alignment from the number held before this block */
      if (u->number_valid) {
        int nb = WSC_FRAME_SYMBOLS / S;
        int b  = in->z_tag.frame_pos != 0;
        next->align.valid     = 1;
        next->align.pos_delta = (nb - in->z_tag.frame_pos % nb) % nb;
        next->align.num_delta = (u->frame_num + 1 - in->z_tag.frame_num - b) & 0xFFFF;
        next->align.lane      = kp;
      }
      u->frame_num = (u->frame_num + 1) & 0xFFFF;
    }

    if (known_pilot(j)) {
      int f[WSC_NUM_POL];
      int e[WSC_NUM_POL];
      rec->known = 1;
      for (o = 0; o < WSC_NUM_POL; o++) {
        wsc_cplx_t v;
        f[o] = (pilot_table[o][j] - q[o]) & 3;
        e[o] = (f[o] - corr_before[o]) & 3;

        /* Frame check terms */
        v         = rot(next->zp[o][kp], (corr_before[o] - pilot_table[o][j]) & 3);
        rec->d[o] = v.im - v.re;
        rec->s[o] = v.re + v.im;
        if (res_before[o] && f[o] != corr_before[o]) {
          rec->errors++;
        }
      }

      /* Resolution */
      for (o = 0; o < WSC_NUM_POL; o++) {
        if (res_before[o]) {
          continue;
        }
        if (u->run_length[o] > 0 && f[o] == u->run_value[o]) {
          u->run_length[o] = u->run_length[o] + 1 > 7 ? 7 : u->run_length[o] + 1;
        } else {
          u->run_value[o]  = f[o];
          u->run_length[o] = 1;
        }
        if (u->run_length[o] >= slip_len) {
          u->corr[o]       = f[o];
          u->resolved[o]   = 1;
          u->run_length[o] = 0;
        }
      }

      /* Cycle slip */
      if (res_before[0] && res_before[1]) {
        if (e[0] == e[1] && e[0] != 0) {
          if (u->slip_length > 0 && e[0] == u->slip_value) {
            u->slip_length = u->slip_length + 1 > 7 ? 7 : u->slip_length + 1;
          } else {
            u->slip_value  = e[0];
            u->slip_length = 1;
          }
        } else {
          u->slip_length = 0;
        }
        if (u->slip_length >= slip_len) {
          u->corr[0]         = f[0];
          u->corr[1]         = f[1];
          u->slip_length     = 0;
          next->events.slip  = 1;
        }
      }
    }

    /* Frame number */
    if (j == SYNC_LAST) {
      u->last_q[0] = q[0];
      u->last_q[1] = q[1];
      u->word      = 0;
      u->dec_ok    = 1;
    } else if (j >= NUMBER_FIRST && j <= NUMBER_LAST) {
      int i = j - NUMBER_FIRST;
      if (u->dec_ok) {
        int g0 = (q[0] - u->last_q[0]) & 3;
        int g1 = (q[1] - u->last_q[1]) & 3;
        if ((g0 & 1) || (g1 & 1)) {
          u->dec_ok = 0;
        } else {
          u->word |= (g0 == 2) << (2 * i);
          u->word |= (g1 == 2) << (2 * i + 1);
          u->last_q[0] = q[0];
          u->last_q[1] = q[1];
        }
      }
      if (j == NUMBER_LAST) {
        if (u->dec_ok) {
          if (u->prev_ok && u->word == ((u->word_prev + 1) & 0xFFFF)) {
            u->frame_num    = u->word;
            u->number_valid = 1;
          }
          u->word_prev = u->word;
          u->prev_ok   = 1;
        } else {
          u->prev_ok = 0;
        }
        u->dec_ok = 0;
      }
    }
  }

  /* Correction: before the pilot up to its symbol, after it beyond */
  for (o = 0; o < WSC_NUM_POL; o++) {
    for (k = 0; k < S; k++) {
      int c = (has_pilot && k <= kp) ? corr_before[o] : u->corr[o];
      next->zp[o][k] = rot(next->zp[o][k], c);
    }
  }
}

/* =============================================================================
 * Clock
 * ============================================================================= */

void wsc_pilot_step(wsc_pilot_t *u, const wsc_pilot_in_t *in, wsc_pilot_out_t *out)
{
  wsc_pilot_out_t next;
  wsc_pilot_events_t hunt_events;
  prec_t rec;
  hunt_t hunt_now;
  jrec_t j3_next;
  int block_change;
  int o;

  if (!in->rst_n) {
    pilot_clear(u);
    *out = u->held;
    return;
  }
  *out = u->held;
  if (in->clear) {
    pilot_clear(u);
    return;
  }
  memset(&next, 0, sizeof(next));
  memset(&hunt_events, 0, sizeof(hunt_events));
  memset(&rec, 0, sizeof(rec));
  hunt_now = u->hunt;

  /* J7: decision of the window result of five clocks ago */
  if (u->j7.clear) {
    u->wrong_data = 0;
    u->phase_ok   = 0;
  }
  if (u->j7.valid) {
    int phase_bad = u->j7.excess > u->j7.limit;

    u->wrong_data = u->j7.err_bad || phase_bad || u->j7.amplitude_bad;
    u->phase_ok   = !phase_bad;
    if (u->wrong_data) {
      next.events.wrong = 1;
    }
  }

  /* J6: threshold products */
  u->j7 = u->j6;
  u->j6 = u->j5;
  if (u->j6.valid) {
    u->j6.limit  = u->j6.scale * u->j6.dot;
    u->j6.excess = u->j6.cross * 128;
  }

  /* J4: cross and dot terms, with the thresholds and format of this clock */
  u->j5 = u->j4;
  if (u->j5.valid) {
    long long cross = u->j5.cross_first - u->j5.cross_second;

    u->j5.cross   = cross < 0 ? -cross : cross;
    u->j5.dot     = u->j5.dot_span + u->j5.dot_diff;
    u->j5.scale   = in->cfg.pilot_phase_thresh;
    if (u->j5.format == WSC_FMT_QPSK) {
      u->j5.scale *= 2;
    }
    u->j5.err_bad = u->j5.e > in->cfg.pilot_err_thresh;
  }

  /* J3: products of the window sums, shifted down to 16 bits, and the
   * amplitude of each output against the limit of the window's format */
  u->j4 = u->j3;
  if (u->j4.valid) {
    long long ds[WSC_NUM_POL];
    long long as[WSC_NUM_POL];
    int       limit = amplitude_limit[u->j4.format < 2 ? u->j4.format : 2];

    for (o = 0; o < WSC_NUM_POL; o++) {
      ds[o] = wsc_floor_pow2(u->j4.ds[o], 3);
      as[o] = wsc_floor_pow2(u->j4.as[o], 3);
      if (as[o] < limit) {
        u->j4.amplitude_bad = 1;
      }
    }
    u->j4.cross_first  = ds[0] * as[1];
    u->j4.cross_second = ds[1] * as[0];
    u->j4.dot_span     = as[0] * as[1];
    u->j4.dot_diff     = ds[0] * ds[1];
  }

  /* H3 and J2 of the block worked two clocks ago */
  memset(&j3_next, 0, sizeof(j3_next));
  if (u->rec[1].valid) {
    hunt_step(u, &u->rec[1], &in->cfg, &hunt_events);
    window_step(u, &u->rec[1], &j3_next);
  }
  u->j3 = j3_next;

  /* Step P with the hunt state of the previous clock, without lock while
   * the move of a recent delay change has not reached it */
  block_change = in->z_valid && wsc_delay_change(in->z_tag.delay);
  if (block_change || u->change_line[0] || u->change_line[1] || u->change_line[2]) {
    u->hunt_p.lock = 0;
    u->hunt_p.swap = 0;
  }
  if (!u->hunt_p.lock) {
    for (o = 0; o < WSC_NUM_POL; o++) {
      u->corr[o]       = 0;
      u->resolved[o]   = 0;
      u->run_length[o] = 0;
    }
    u->slip_length  = 0;
    u->dec_ok       = 0;
    u->word         = 0;
    u->last_q[0]    = 0;
    u->last_q[1]    = 0;
    u->word_prev    = 0;
    u->prev_ok      = 0;
    u->number_valid = 0;
  }
  if (in->z_valid) {
    pilot_step(u, in, &next, &rec);
    u->r = (u->r + u->symbols) & 2047;
  }
  u->rec[1] = u->rec[0];
  u->rec[0] = rec;
  u->hunt_p = hunt_now;
  u->change_line[2] = u->change_line[1];
  u->change_line[1] = u->change_line[0];
  u->change_line[0] = block_change;

  /* An applied operation clears the skew report */
  if (in->op_applied) {
    u->skew_valid = 0;
    u->skew       = 0;
  }

  /* Status and events held from the next clock */
  next.status.lock         = u->hunt.lock;
  next.status.swap         = u->hunt.swap;
  next.status.position     = u->hunt.p7 & 31;
  next.status.number_valid = u->number_valid;
  next.status.quadrant[0]  = u->corr[0];
  next.status.quadrant[1]  = u->corr[1];
  next.status.frame_num    = u->frame_num;
  next.status.wrong_data   = u->wrong_data;
  next.status.phase_ok     = u->phase_ok;
  next.status.skew_valid   = u->skew_valid;
  next.status.skew         = u->skew;
  next.status.skew_epoch   = u->skew_epoch;
  next.events.lock         = hunt_events.lock;
  next.events.unlock       = hunt_events.unlock;
  next.events.duplicate    = hunt_events.duplicate;
  u->held = next;
}
