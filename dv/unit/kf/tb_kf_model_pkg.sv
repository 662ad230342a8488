package tb_kf_model_pkg;

  import gct_pkg::*;

  typedef longint num_t;

  typedef struct {
    num_t x[4];
    num_t p[4][4];
    num_t chi2_layer[6];
  } fit_state_t;

  // how often the corner cases were reached
  int unsigned seen_updates;
  int unsigned seen_det_zero;
  int unsigned seen_det_negative;
  int unsigned seen_index_low;
  int unsigned seen_index_high;
  int unsigned seen_bitlen_one;
  int unsigned seen_bitlen_max;
  int unsigned seen_gain_sat;
  int unsigned seen_chi2_sat;
  int unsigned seen_par_sat;
  int unsigned seen_cov_sat;
  int unsigned seen_arc_cut;
  int unsigned seen_pred_sat;

  function automatic num_t sat(num_t v, int w);
    num_t hi;
    num_t lo;
    hi = (num_t'(1) <<< (w - 1)) - 1;
    lo = -hi - 1;
    if (v > hi) return hi;
    if (v < lo) return lo;
    return v;
  endfunction

  function automatic num_t clamp(num_t v, num_t lo, num_t hi);
    if (v < lo) return lo;
    if (v > hi) return hi;
    return v;
  endfunction

  function automatic int bitlen(num_t v);
    int len;
    len = 0;
    while (v > 0) begin
      v = v >>> 1;
      len++;
    end
    return len;
  endfunction

  function automatic num_t shl(num_t v, int k);
    if (k >= 0) return v <<< k;
    return v >>> (-k);
  endfunction

  function automatic num_t cov(fit_state_t st, int i, int j);
    return (i <= j) ? st.p[i][j] : st.p[j][i];
  endfunction

  // step 1
  function automatic void measurement(input stub_t h, output num_t r, output num_t m1,
                                      output num_t m2);
    r  = num_t'(h.r);
    m1 = num_t'(h.phi) <<< 2;
    m2 = num_t'(h.z) <<< 3;
  endfunction

  // step 2, w is asin(a) / a - 1 in units of 2^-18
  function automatic void residual(input fit_state_t st, input num_t r, input num_t m1,
                                   input num_t m2, output num_t e1, output num_t e2);
    num_t a, b, q, h2, h1, w;
    num_t phi, z, p1, p2;
    a   = (st.x[0] * r + (num_t'(1) <<< 11)) >>> 12;
    b   = (st.x[2] * r + (num_t'(1) <<< 8)) >>> 9;
    q   = (a * a + (num_t'(1) <<< 17)) >>> 18;
    h2  = (num_t'(175797) * q + (num_t'(1) <<< 15)) >>> 16;
    h1  = ((num_t'(119696) + h2) * q + (num_t'(1) <<< 15)) >>> 16;
    w   = ((num_t'(107802) + h1) * q + (num_t'(1) <<< 15)) >>> 16;
    phi = st.x[1] - a - ((a * w + (num_t'(1) <<< 17)) >>> 18);
    z   = st.x[3] + b + ((b * w + (num_t'(1) <<< 17)) >>> 18);
    p1  = sat(phi, 18);
    p2  = sat(z, 18);
    if (a >= 25000 || a <= -25000) seen_arc_cut++;
    if (p1 != phi || p2 != z) seen_pred_sat++;
    e1 = sat(m1 - p1, 18);
    e2 = sat(m2 - p2, 18);
  endfunction

  // step 3
  function automatic void columns(input fit_state_t st, input num_t r, output num_t c1[4],
                                  output num_t c2[4]);
    for (int i = 0; i < 4; i++) begin
      c1[i] = sat(cov(st, i, 1) - ((cov(st, i, 0) * r) >>> 12), 24);
      c2[i] = sat(cov(st, i, 3) + ((cov(st, i, 2) * r) >>> 9), 24);
    end
  endfunction

  // step 4
  function automatic void innovation(input num_t c1[4], input num_t c2[4], input num_t r,
                                     input num_t var_phi, input num_t var_z, output num_t s11,
                                     output num_t s12, output num_t s22);
    s11 = sat(c1[1] - ((c1[0] * r) >>> 12) + var_phi, 24);
    s12 = sat(c2[1] - ((c2[0] * r) >>> 12), 24);
    s22 = sat(c2[3] + ((c2[2] * r) >>> 9) + var_z, 24);
  endfunction

  // step 6
  function automatic void reciprocal(input num_t det, input const_bank_t c, output int n,
                                     output num_t y1);
    num_t d;
    num_t y0;
    num_t t;
    num_t u;
    int   idx;
    n   = bitlen(det);
    d   = shl(det, 18 - n);
    idx = int'((d >>> 9) & 255);
    y0  = num_t'(c.fit_recip[idx]);
    t   = (d * y0) >>> 17;
    u   = clamp((num_t'(1) <<< 18) - t, 0, (num_t'(1) <<< 18) - 1);
    y1  = ((y0 * u + (num_t'(1) <<< 16)) >>> 17);
    if (y1 > (num_t'(1) <<< 18) - 1) y1 = (num_t'(1) <<< 18) - 1;
    if (idx == 0) seen_index_low++;
    if (idx == 255) seen_index_high++;
    if (n == 1) seen_bitlen_one++;
    if (n >= 46) seen_bitlen_max++;
  endfunction

  // step 7
  function automatic void normalize(input num_t a, input num_t y1, output num_t g, output int f);
    num_t mag;
    if (a == 0) begin
      g = 0;
      f = 0;
      return;
    end
    mag = (a < 0) ? -a : a;
    f   = bitlen(mag) - 17;
    g   = sat((shl(a, -f) * y1) >>> 17, 18);
  endfunction

  // step 8
  function automatic num_t comb(num_t v1, num_t v2, num_t ga, int fa, num_t gb, int fb, int n,
                                int o, int tw, int w);
    num_t t1;
    num_t t2;
    num_t sum;
    t1  = sat(shl(v1 * ga, fa - n + o), tw);
    t2  = sat(shl(v2 * gb, fb - n + o), tw);
    sum = sat(t1 + t2, w);
    if (w == 18 && sum != t1 + t2) seen_gain_sat++;
    return sum;
  endfunction

  // one layer with a hit, steps 1 to 12
  function automatic num_t update(inout fit_state_t st, input stub_t h, input const_bank_t c,
                                  input int layer);
    num_t r, m1, m2, e1, e2;
    num_t c1[4];
    num_t c2[4];
    num_t s11, s12, s22, det, y1;
    num_t g11, g12, g22;
    int f11, f12, f22, n;
    num_t k1[4];
    num_t k2[4];
    num_t w1, w2, q, chi2, next;
    fit_state_t old;

    seen_updates++;
    measurement(h, r, m1, m2);
    residual(st, r, m1, m2, e1, e2);
    columns(st, r, c1, c2);
    innovation(c1, c2, r, num_t'(c.var_phi[layer]), num_t'(c.var_z[layer]), s11, s12, s22);

    det = s11 * s22 - s12 * s12;
    if (det <= 0) begin
      if (det == 0) seen_det_zero++;
      else seen_det_negative++;
      return 4095;
    end

    reciprocal(det, c, n, y1);
    normalize(s22, y1, g11, f11);
    normalize(-s12, y1, g12, f12);
    normalize(s11, y1, g22, f22);

    for (int j = 0; j < 4; j++) begin
      k1[j] = comb(c1[j], c2[j], g11, f11, g12, f12, n, 14, 20, 18);
      k2[j] = comb(c1[j], c2[j], g12, f12, g22, f22, n, 14, 20, 18);
    end

    w1 = comb(e1, e2, g11, f11, g12, f12, n, 21, 26, 24);
    w2 = comb(e1, e2, g12, f12, g22, f22, n, 21, 26, 24);
    q = (e1 * w1 + e2 * w2) >>> 14;
    chi2 = clamp(q, 0, 4095);
    if (q > 4095) seen_chi2_sat++;

    old = st;
    for (int j = 0; j < 4; j++) begin
      next = old.x[j] + ((k1[j] * e1 + k2[j] * e2 + (num_t'(1) <<< 12)) >>> 13);
      st.x[j] = sat(next, 18);
      if (st.x[j] != next) seen_par_sat++;
    end

    for (int i = 0; i < 4; i++) begin
      for (int j = i; j < 4; j++) begin
        next = old.p[i][j] - ((c1[i] * k1[j] + c2[i] * k2[j]) >>> 13);
        st.p[i][j] = sat(next, 24);
        if (st.p[i][j] != next) seen_cov_sat++;
      end
    end
    return chi2;
  endfunction

  // a whole thread, from the seed helix to the fitted track
  function automatic fitted_t fit(cand_t cand, const_bank_t c);
    fit_state_t st;
    fitted_t out;
    num_t init;
    num_t total;

    out = '0;
    if (!cand.valid) return out;

    st.x[0] = num_t'(cand.par.rinv);
    st.x[1] = num_t'(cand.par.phi0);
    st.x[2] = num_t'(cand.par.tanl);
    st.x[3] = num_t'(cand.par.z0);
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        st.p[i][j] = 0;
      end
      init = num_t'(c.cov_init[cand.cid.stype][i]);
      st.p[i][i] = (init > 8388607) ? 8388607 : init;
    end

    total = 0;
    for (int layer = 0; layer < 6; layer++) begin
      st.chi2_layer[layer] = 0;
      if (cand.hit[layer]) begin
        st.chi2_layer[layer] = update(st, cand.stub[layer], c, layer);
      end
      total += st.chi2_layer[layer];
    end

    out.valid = 1'b1;
    out.cid = cand.cid;
    out.par.rinv = ParW'(st.x[0]);
    out.par.phi0 = ParW'(st.x[1]);
    out.par.tanl = ParW'(st.x[2]);
    out.par.z0 = ParW'(st.x[3]);
    out.chi2 = Chi2W'((total > 65535) ? 65535 : total);
    for (int layer = 0; layer < 6; layer++) begin
      out.chi2_layer[layer] = Chi2LayerW'(st.chi2_layer[layer]);
      out.origin[layer] = cand.stub[layer].origin;
    end
    out.hit = cand.hit;
    return out;
  endfunction

endpackage
