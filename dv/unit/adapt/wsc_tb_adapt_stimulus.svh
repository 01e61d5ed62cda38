// =============================================================================
// wsc_tb_adapt_stimulus.svh: blocks, configurations and sets of the bench
// =============================================================================

function automatic coef_set_t identity_set();
  coef_set_t c;
  c = '0;
  c[0][0][CENTRE].re = COEF_W'(1 << COEF_FRAC);
  c[1][1][CENTRE].re = COEF_W'(1 << COEF_FRAC);
  return c;
endfunction

function automatic int clip(int v, int limit);
  if (v > limit) return limit;
  if (v < -limit) return -limit;
  return v;
endfunction

// Level of one dimension of a square constellation with unit mean
// symbol power, index 0 the most negative
function automatic real level(int format, int index);
  case (format)
    0:       return (2.0 * real'(index) - 1.0) / $sqrt(2.0);
    1:       return (2.0 * real'(index) - 3.0) / $sqrt(10.0);
    default: return (2.0 * real'(index) - 7.0) / $sqrt(42.0);
  endcase
endfunction

function automatic int levels(int format);
  return (format == 0) ? 2 : (format == 1) ? 4 : 8;
endfunction

function automatic bit next_valid();
  if (burst_on != 0) begin
    burst_count++;
    if (burst_phase && burst_count > burst_on) begin
      burst_phase = 1'b0;
      burst_count = 1;
    end else if (!burst_phase && burst_count > burst_off) begin
      burst_phase = 1'b1;
      burst_count = 1;
    end
    return burst_phase;
  end
  return rng.chance(valid_num, valid_den);
endfunction

function automatic cfg_t random_cfg();
  cfg_t c = cfg_q;
  c.format = format_e'((format_fixed >= 0) ? format_fixed : rng.range(0, 2));
  c.mu_cma = MU_SHIFT_W'(rng.range(mu_lo, mu_hi));
  c.leak = rng.chance(leak_num, leak_den) ? LEAK_W'(rng.range(1, 31)) : '0;
  if (rng.chance(1, 2)) begin
    for (int i = 0; i < selected; i++) c.slot[i] = 4'(rng.range(0, 15));
    c.slot_step = 4'(rng.range(0, 15));
  end
  if (rng.chance(1, 4)) begin
    cfg_t base = cfg_reset(S);
    for (int h = 0; h < rings; h++) begin
      int v = int'(base.ring_power[h]) + rng.range(-2000, 2000);
      c.ring_power[h] = RING_W'((v < 0) ? 0 : (v > 65535) ? 65535 : v);
    end
  end else if (rng.chance(1, 8)) begin
    for (int h = 0; h < rings; h++) c.ring_power[h] = RING_W'(rng.range(0, 65535));
  end else if (rng.chance(1, 3)) begin
    c.ring_power = cfg_reset(S).ring_power;
  end
  c.bps_half = BPS_HALF_W'(rng.range(0, 4));
  c.mu_dd = MU_SHIFT_W'(rng.range(mu_lo, mu_hi));
  c.mu_dpc = MU_SHIFT_W'(rng.range(mu_lo, mu_hi));
  c.dpc_weight = rng.chance(1, 2);
  c.fls_pairs = 16'(rng.chance(1, 8) ? rng.range(0, 3) : rng.range(4, 200));
  c.fls_margin = 16'(rng.chance(1, 4) ? 0 : rng.range(0, 400));
  if (modulus_random) begin
    for (int f = 0; f < 3; f++) begin
      int v = int'(cfg_reset(S).cma_modulus[f]) + rng.range(-6000, 6000);
      c.cma_modulus[f] = rng.chance(1, 8) ? RING_W'(rng.range(0, 65535)) : RING_W'(v);
    end
  end
  return c;
endfunction

function automatic r_block_t make_r(format_e format);
  r_block_t r;
  real      sym_re[NUM_POL][S];
  real      sym_im[NUM_POL][S];
  real      c = $cos(mix_angle);
  real      s = $sin(mix_angle);
  real      pc = $cos(mix_phase);
  real      ps = $sin(mix_phase);
  case (r_mode)
    R_UNIFORM: begin
      for (int q = 0; q < pols; q++) begin
        for (int n = 0; n < samples; n++) begin
          r[q][n].re = SAMPLE_W'(rng.range(-127, 127));
          r[q][n].im = SAMPLE_W'(rng.range(-127, 127));
        end
      end
    end
    R_CONST: begin
      for (int q = 0; q < pols; q++) begin
        for (int n = 0; n < samples; n++) begin
          r[q][n] = r_const;
          if (r_const_flip && q == 1) begin
            r[q][n].re = -r_const.re;
            r[q][n].im = -r_const.im;
          end
        end
      end
    end
    default: begin
      // Symbols at the AGC target amplitude, turned by the differential
      // phase and mixed by a unitary matrix, with the symbol on the odd
      // sample and the even one between symbols, or the other way round
      for (int p = 0; p < pols; p++) begin
        real ph = common_phase + ((p == 0) ? 0.5 : -0.5) * diff_phase;
        for (int k = 0; k < symbols; k++) begin
          real a = r_amplitude * level(format, rng.range(0, levels(format) - 1));
          real b = r_amplitude * level(format, rng.range(0, levels(format) - 1));
          sym_re[p][k] = a * $cos(ph) - b * $sin(ph);
          sym_im[p][k] = a * $sin(ph) + b * $cos(ph);
        end
      end
      for (int k = 0; k < symbols; k++) begin
        real a_re = c * sym_re[0][k] - s * (pc * sym_re[1][k] - ps * sym_im[1][k]);
        real a_im = c * sym_im[0][k] - s * (pc * sym_im[1][k] + ps * sym_re[1][k]);
        real b_re = s * (pc * sym_re[0][k] + ps * sym_im[0][k]) + c * sym_re[1][k];
        real b_im = s * (pc * sym_im[0][k] - ps * sym_re[0][k]) + c * sym_im[1][k];
        int  n = r_even ? 2 * k : 2 * k + 1;
        r[0][n].re = SAMPLE_W'(clip(int'($rtoi(a_re + r_noise * rng.gauss() + 1000.5) - 1000), 127));
        r[0][n].im = SAMPLE_W'(clip(int'($rtoi(a_im + r_noise * rng.gauss() + 1000.5) - 1000), 127));
        r[1][n].re = SAMPLE_W'(clip(int'($rtoi(b_re + r_noise * rng.gauss() + 1000.5) - 1000), 127));
        r[1][n].im = SAMPLE_W'(clip(int'($rtoi(b_im + r_noise * rng.gauss() + 1000.5) - 1000), 127));
      end
      for (int q = 0; q < pols; q++) begin
        for (int k = 0; k < symbols; k++) begin
          if (r_even) begin
            int next_re = (k == symbols - 1) ? int'(r[q][2*k].re) : int'(r[q][2*k+2].re);
            int next_im = (k == symbols - 1) ? int'(r[q][2*k].im) : int'(r[q][2*k+2].im);
            r[q][2*k+1].re = SAMPLE_W'((int'(r[q][2*k].re) + next_re) / 2);
            r[q][2*k+1].im = SAMPLE_W'((int'(r[q][2*k].im) + next_im) / 2);
          end else begin
            int prev_re = (k == 0) ? 0 : int'(r[q][2*k-1].re);
            int prev_im = (k == 0) ? 0 : int'(r[q][2*k-1].im);
            r[q][2*k].re = SAMPLE_W'((prev_re + int'(r[q][2*k+1].re)) / 2);
            r[q][2*k].im = SAMPLE_W'((prev_im + int'(r[q][2*k+1].im)) / 2);
          end
        end
      end
    end
  endcase
  return r;
endfunction

// Butterfly output with the bench's copy of the active bank
function automatic x_block_t filter(r_block_t r, r_block_t history, coef_set_t m);
  x_block_t x;
  for (int p = 0; p < pols; p++) begin
    for (int k = 0; k < symbols; k++) begin
      longint a_re = 0;
      longint a_im = 0;
      for (int q = 0; q < pols; q++) begin
        for (int t = 0; t < taps; t++) begin
          int      j = 2 * k + 1 - t;
          sample_t v = (j >= 0) ? r[q][j] : history[q][j+2*S];
          a_re += longint'(m[p][q][t].re) * longint'(v.re) - longint'(m[p][q][t].im) * longint'(v.im);
          a_im += longint'(m[p][q][t].re) * longint'(v.im) + longint'(m[p][q][t].im) * longint'(v.re);
        end
      end
      x[p][k].re = X_W'(sat(rnd(a_re, BF_SHIFT), X_W));
      x[p][k].im = X_W'(sat(rnd(a_im, BF_SHIFT), X_W));
    end
  end
  return x;
endfunction

function automatic x_block_t make_x(r_block_t r, r_block_t history);
  x_block_t x;
  case (x_mode)
    X_FILTERED: x = filter(r, history, bank);
    X_CONST: begin
      // With x_flip the sign alternates from block to block, so constant
      // gradients of alternating sign keep the coefficients bounded
      xsym_t v = x_const;
      if (x_flip && flip_state) begin
        v.re = -x_const.re;
        v.im = -x_const.im;
      end
      flip_state = !flip_state;
      for (int p = 0; p < pols; p++) begin
        for (int k = 0; k < symbols; k++) x[p][k] = v;
      end
    end
    X_RING: begin
      for (int p = 0; p < pols; p++) begin
        for (int k = 0; k < symbols; k++) begin
          int  f = rng.range(0, 2);
          real a = 128.0 * level(f, rng.range(0, levels(f) - 1));
          real b = 128.0 * level(f, rng.range(0, levels(f) - 1));
          real w = 6.283185307179586 * rng.uniform();
          real re = a * $cos(w) - b * $sin(w) + x_noise * rng.gauss();
          real im = a * $sin(w) + b * $cos(w) + x_noise * rng.gauss();
          x[p][k].re = X_W'(clip(int'($rtoi(re + 10000.5) - 10000), 2047));
          x[p][k].im = X_W'(clip(int'($rtoi(im + 10000.5) - 10000), 2047));
        end
      end
    end
    default: begin
      for (int p = 0; p < pols; p++) begin
        for (int k = 0; k < symbols; k++) begin
          x[p][k].re = X_W'(rng.range(-x_amplitude, x_amplitude));
          x[p][k].im = X_W'(rng.range(-x_amplitude, x_amplitude));
        end
      end
    end
  endcase
  return x;
endfunction

function automatic coef_set_t random_set(int amplitude);
  coef_set_t c;
  for (int p = 0; p < pols; p++) begin
    for (int q = 0; q < pols; q++) begin
      for (int t = 0; t < taps; t++) begin
        c[p][q][t].re = COEF_W'(rng.range(-amplitude, amplitude - 1));
        c[p][q][t].im = COEF_W'(rng.range(-amplitude, amplitude - 1));
      end
    end
  end
  return c;
endfunction
