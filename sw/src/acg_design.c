/*
 * Acadia-GNSS driver: loop coefficient design for the host (the tracking-loop unit page,
 * "Coefficient sets and design"; the engine computes none of it). PLL gains from the
 * tracking-loop thesis's prototype poles (section 3.4.3) mapped to z = exp(s Tm) and matched
 * to the estimator error's characteristic polynomial; FLL and DLL gains from their
 * bandwidths; the NCO-word conversion W = 2^16 / Ns; each value encoded as M x 2^-S.
 */
#include <math.h>
#include <string.h>

#include "acg_drv.h"

#define COEF_MANT_MAX 65535.0
#define COEF_SHIFT_MAX 63u

/* Monic real polynomial coefficients, highest first: p[0] = 1. */
typedef struct {
  double c[4];
  int order;
} poly_t;

/* A real root of u^3 + b u^2 + c u + d (Newton from a bracket found by bisection). */
static double cubic_real_root(double b, double c, double d) {
  double lo = -1.0;
  double hi = 1.0;
  while ((((lo + b) * lo + c) * lo + d) > 0.0) lo *= 2.0;
  while ((((hi + b) * hi + c) * hi + d) < 0.0) hi *= 2.0;
  for (int k = 0; k < 200; k++) {
    double mid = 0.5 * (lo + hi);
    if ((((mid + b) * mid + c) * mid + d) < 0.0) {
      lo = mid;
    } else {
      hi = mid;
    }
  }
  return 0.5 * (lo + hi);
}

/* z-plane factor of the s-plane quadratic s^2 + p s + q (roots mapped by exp(s tm)): the real
 * coefficients (a1, a0) of z^2 + a1 z + a0. */
static void map_quadratic(double p, double q, double tm, double *a1, double *a0) {
  double disc = p * p / 4.0 - q;
  if (disc < 0.0) {
    double re = -p / 2.0;
    double im = sqrt(-disc);
    *a1 = -2.0 * exp(re * tm) * cos(im * tm);
    *a0 = exp(2.0 * re * tm);
  } else {
    double r1 = -p / 2.0 + sqrt(disc);
    double r2 = -p / 2.0 - sqrt(disc);
    *a1 = -(exp(r1 * tm) + exp(r2 * tm));
    *a0 = exp((r1 + r2) * tm);
  }
}

/* P(z) = prod (z - exp(s_i tm)) of the prototype of noise bandwidth bn. */
static poly_t prototype(double bn, double tm, int third) {
  poly_t out;
  memset(&out, 0, sizeof(out));
  out.c[0] = 1.0;
  if (third) {
    /* s^3 + 2.4 w0 s^2 + 1.1 w0^2 s + w0^3, w0 = bn / 0.7845. */
    double w0 = bn / 0.7845;
    double b = 2.4 * w0;
    double c = 1.1 * w0 * w0;
    double d = w0 * w0 * w0;
    double r = cubic_real_root(b, c, d);
    /* Deflated: s^2 + (b + r) s + (c + r (b + r)). */
    double a1 = 0.0;
    double a0 = 0.0;
    double z1 = exp(r * tm);
    map_quadratic(b + r, c + r * (b + r), tm, &a1, &a0);
    out.order = 3;
    out.c[1] = a1 - z1;
    out.c[2] = a0 - z1 * a1;
    out.c[3] = -z1 * a0;
  } else {
    /* s^2 + 1.414 w0 s + w0^2, w0 = bn / 0.53. */
    double w0 = bn / 0.53;
    out.order = 2;
    map_quadratic(1.414 * w0, w0 * w0, tm, &out.c[1], &out.c[2]);
  }
  return out;
}

static double prewarp(double bp, double tm, int third) {
  double x = bp * tm;
  if (third) return bp * (0.997 - 1.586 * x + 1.673 * x * x);
  return bp * (0.984 - 1.861 * x + 2.646 * x * x);
}

/* Coefficients c1..cn of det(z I - (F_L - K H_L)) (n = 2 or 3). */
static void error_charpoly(const double k[3], double length, int n, double out[3]) {
  double f[3][3] = {{1.0, length, length * (length - 1.0) / 2.0}, {0.0, 1.0, length},
                    {0.0, 0.0, 1.0}};
  double h[3] = {1.0, length / 2.0, (length - 1.0) * (2.0 * length - 1.0) / 12.0};
  double m[3][3];
  for (int i = 0; i < n; i++) {
    for (int j = 0; j < n; j++) m[i][j] = f[i][j] - k[i] * h[j];
  }
  if (n == 2) {
    out[0] = -(m[0][0] + m[1][1]);
    out[1] = m[0][0] * m[1][1] - m[0][1] * m[1][0];
    return;
  }
  out[0] = -(m[0][0] + m[1][1] + m[2][2]);
  out[1] = (m[0][0] * m[1][1] - m[0][1] * m[1][0]) + (m[0][0] * m[2][2] - m[0][2] * m[2][0]) +
           (m[1][1] * m[2][2] - m[1][2] * m[2][1]);
  out[2] = -(m[0][0] * (m[1][1] * m[2][2] - m[1][2] * m[2][1]) -
             m[0][1] * (m[1][0] * m[2][2] - m[1][2] * m[2][0]) +
             m[0][2] * (m[1][0] * m[2][1] - m[1][1] * m[2][0]));
}

/* Solves a x = y (n = 2 or 3) by elimination with partial pivoting. */
static int solve(double a[3][3], double y[3], int n, double x[3]) {
  for (int col = 0; col < n; col++) {
    int piv = col;
    for (int r = col + 1; r < n; r++) {
      if (fabs(a[r][col]) > fabs(a[piv][col])) piv = r;
    }
    if (fabs(a[piv][col]) < 1e-300) return ACG_EINVAL;
    for (int c = 0; c < n; c++) {
      double t = a[col][c];
      a[col][c] = a[piv][c];
      a[piv][c] = t;
    }
    double t = y[col];
    y[col] = y[piv];
    y[piv] = t;
    for (int r = col + 1; r < n; r++) {
      double f = a[r][col] / a[col][col];
      for (int c = col; c < n; c++) a[r][c] -= f * a[col][c];
      y[r] -= f * y[col];
    }
  }
  for (int r = n - 1; r >= 0; r--) {
    double s = y[r];
    for (int c = r + 1; c < n; c++) s -= a[r][c] * x[c];
    x[r] = s / a[r][r];
  }
  return ACG_OK;
}

/* PLL gains K1, K2, K3 (K3 = 0 for second order). */
static int design_pll(double bp, double tm, uint32_t length, int third, double gains[3]) {
  poly_t p = prototype(prewarp(bp, tm, third), tm, third);
  int n = third ? 3 : 2;
  gains[0] = gains[1] = gains[2] = 0.0;
  if (length == 1u) {
    if (third) {
      double p1 = 1.0 + p.c[1] + p.c[2] + p.c[3];
      double pm1 = -1.0 + p.c[1] - p.c[2] + p.c[3];
      gains[2] = p1;
      gains[0] = 2.0 + pm1 / 4.0;
      gains[1] = 2.0 * (p.c[1] + 3.0 - gains[0]);
    } else {
      gains[0] = (3.0 + p.c[1] - p.c[2]) / 2.0;
      gains[1] = 1.0 + p.c[1] + p.c[2];
    }
    return ACG_OK;
  }
  /* The coefficients are affine in K: base + sum_j K_j (column j). */
  double zero[3] = {0.0, 0.0, 0.0};
  double base[3];
  double a[3][3];
  double y[3];
  error_charpoly(zero, (double)length, n, base);
  for (int j = 0; j < n; j++) {
    double e[3] = {0.0, 0.0, 0.0};
    double col[3];
    e[j] = 1.0;
    error_charpoly(e, (double)length, n, col);
    for (int i = 0; i < n; i++) a[i][j] = col[i] - base[i];
  }
  for (int i = 0; i < n; i++) y[i] = p.c[i + 1] - base[i];
  return solve(a, y, n, gains);
}

int acg_design_values(const acg_loop_design_t *d, double v[ACG_NUM_COEFS]) {
  double gains[3];
  uint32_t length = d->length ? d->length : 1u;
  double tm = d->t * (double)length;
  double sk;
  double unit;
  if (!(d->t > 0.0) || !(d->fs_hz > 0.0) || d->bp < 0.0 || d->bf < 0.0 || d->bc < 0.0)
    return ACG_EINVAL;
  for (int k = 0; k < ACG_NUM_COEFS; k++) v[k] = 0.0;
  if (design_pll(d->bp, tm, length, d->third, gains) != ACG_OK) return ACG_EINVAL;
  v[ACG_K1] = gains[0];
  v[ACG_K2] = gains[1];
  v[ACG_K3] = d->third ? gains[2] : 0.0;
  v[ACG_G] = 1.0 / (double)length;
  if (length > 1u) v[ACG_Q] = 1.0 / (double)length;
  /* FLL, only without coherent symbol integration. */
  if (length == 1u && d->bf > 0.0) {
    if (!d->fll_second) {
      v[ACG_F2] = 1.0 - exp(-4.0 * d->bf * d->t);
    } else {
      double wf = d->bf / 0.53;
      double a1 = 0.0;
      double a0 = 0.0;
      map_quadratic(1.414 * wf, wf * wf, d->t, &a1, &a0);
      /* t = z1 + z2 = -a1, d = z1 z2 = a0. */
      v[ACG_F3] = 1.0 + a0 + a1;
      v[ACG_F2] = 2.0 + v[ACG_F3] / 2.0 + a1;
    }
  }
  /* W = 2^16 / Ns, Ns = T fs. */
  v[ACG_W] = 65536.0 / (d->t * d->fs_hz);
  /* DLL: Sk = 2^32 / fs, slope g = (2 - Dc) / 2. */
  sk = 4294967296.0 / d->fs_hz;
  unit = (2.0 - d->spacing) / 2.0 * sk / 32768.0;
  if (!d->bc_second) {
    v[ACG_D6] = 4.0 * d->bc * unit;
  } else {
    double wc = d->bc / 0.53;
    v[ACG_D6] = 1.414 * wc * unit;
    v[ACG_D7] = wc * wc * tm * unit;
  }
  return ACG_OK;
}

int acg_coef_encode(double value, acg_coef_t *coef) {
  uint32_t shift = 0;
  double mant;
  if (!(value >= 0.0)) return ACG_EINVAL;
  if (value == 0.0) {
    coef->mant = 0;
    coef->shift = 0;
    return ACG_OK;
  }
  while (shift < COEF_SHIFT_MAX && ldexp(value, (int)shift + 1) < COEF_MANT_MAX + 0.5) shift++;
  /* Round half to even, as the default rounding mode does. */
  mant = nearbyint(ldexp(value, (int)shift));
  if (mant > COEF_MANT_MAX) return ACG_EINVAL;
  coef->mant = (uint32_t)mant;
  coef->shift = shift;
  return ACG_OK;
}

int acg_design_set(const acg_loop_design_t *d, acg_coef_t coef[ACG_NUM_COEFS]) {
  double v[ACG_NUM_COEFS];
  int rc = acg_design_values(d, v);
  if (rc != ACG_OK) return rc;
  for (int k = 0; k < ACG_NUM_COEFS; k++) {
    rc = acg_coef_encode(v[k], &coef[k]);
    if (rc != ACG_OK) return rc;
  }
  return ACG_OK;
}
