package tb_kf_stim_pkg;

  import gct_pkg::*;
  import gct_const_pkg::*;

  typedef enum int {
    STIM_REAL,
    STIM_MISS,
    STIM_SAT,
    STIM_EDGE,
    STIM_RAND,
    STIM_EMPTY,
    STIM_CIRCLE
  } stim_e;

  typedef enum int {
    CFG_DEFAULT,
    CFG_TUNED,
    CFG_EDGE,
    CFG_GARBAGE
  } cfg_e;

  function automatic int signed urange(int signed lo, int signed hi);
    return lo + int'($urandom_range(0, hi - lo));
  endfunction

  function automatic int signed pick4(int signed a, int signed b, int signed c, int signed d);
    case ($urandom_range(
        0, 3
    ))
      0: return a;
      1: return b;
      2: return c;
      default: return d;
    endcase
  endfunction

  // constant sets
  function automatic const_bank_t make_cfg(cfg_e kind);
    const_bank_t c;
    c = DefaultConsts;
    case (kind)
      CFG_TUNED: begin
        for (int l = 0; l < NumLayers; l++) begin
          c.var_phi[l] = CovW'(24 + 8 * l);
          c.var_z[l]   = c.var_z[l] >> 1;
        end
        for (int s = 0; s < NumSeedTypesMax; s++) begin
          c.cov_init[s][0] = CovW'(urange(4096, 4000000));
          c.cov_init[s][1] = CovW'(urange(256, 65536));
          c.cov_init[s][2] = CovW'(urange(4096, 4000000));
          c.cov_init[s][3] = CovW'(urange(4096, 4000000));
        end
      end
      CFG_EDGE: begin
        for (int l = 0; l < NumLayers; l++) begin
          c.var_phi[l] = (l < 3) ? '0 : CovW'(1);
          c.var_z[l]   = (l < 3) ? '0 : CovW'(1);
        end
        c.cov_init[0] = {CovW'(1), CovW'(5), CovW'(1), CovW'(5)};
        c.cov_init[1] = {CovW'(1), CovW'(0), CovW'(511), CovW'(0)};
        c.cov_init[2] = {CovW'(87381), CovW'(0), CovW'(3), CovW'(0)};
        c.cov_init[3] = '1;
        c.cov_init[4] = {CovW'(5), CovW'(100), CovW'(0), CovW'(100)};
        c.cov_init[5] = {CovW'(1 << 20), CovW'(0), CovW'(1 << 20), CovW'(0)};
        c.cov_init[6] = {CovW'(1), CovW'(0), CovW'((1 << 17) + 1), CovW'(0)};
        c.cov_init[7] = {CovW'(8388607), CovW'(8388607), CovW'(8388607), CovW'(8388607)};
        for (int s = 8; s < NumSeedTypesMax; s++) begin
          for (int k = 0; k < 4; k++) c.cov_init[s][k] = CovW'($urandom);
        end
      end
      CFG_GARBAGE: begin
        for (int l = 0; l < NumLayers; l++) begin
          c.var_phi[l] = CovW'(pick4(0, 1, int'($urandom_range(0, 4095)), int'($urandom)));
          c.var_z[l]   = CovW'(pick4(0, 1, int'($urandom_range(0, 4095)), int'($urandom)));
        end
        for (int s = 0; s < NumSeedTypesMax; s++) begin
          for (int k = 0; k < 4; k++) begin
            c.cov_init[s][k] =
                CovW'(pick4(0, 8388607, int'($urandom_range(0, 65535)), int'($urandom)));
          end
        end
        for (int i = 0; i < FitRecipEntries; i++) begin
          c.fit_recip[i] =
              RecipW'(pick4(0, (1 << RecipW) - 1, int'($urandom), int'(c.fit_recip[i])));
        end
      end
      default: ;
    endcase
    return c;
  endfunction

  function automatic stub_t make_stub(int signed phi, int signed z, int r);
    stub_t h;
    h = '0;
    h.phi = PhiStoredW'(phi);
    h.z = ZW'(z);
    h.r = RadiusW'(r);
    h.bend = BendW'($urandom);
    h.origin = OriginW'($urandom);
    h.primary = 1'($urandom);
    return h;
  endfunction

  function automatic int signed clip(longint v, int w);
    longint hi;
    hi = (longint'(1) <<< (w - 1)) - 1;
    if (v > hi) return int'(hi);
    if (v < -hi - 1) return int'(-hi - 1);
    return int'(v);
  endfunction

  // stored phi and z of a stub on the exact circle of the helix
  function automatic void on_circle(longint rinv, longint phi0, longint tanl, longint z0,
                                    longint radius, output int signed phi, output int signed z);
    real angle, turn, path;
    angle = real'(rinv * radius) / 4096.0 * $acos(-1.0) / 262144.0;
    turn  = $asin(angle) * 262144.0 / $acos(-1.0);
    path  = real'(tanl * radius) / 512.0;
    if (angle != 0.0) path = path * $asin(angle) / angle;
    phi = clip(longint'((real'(phi0) - turn) / 4.0), PhiStoredW);
    z   = clip(longint'((real'(z0) + path) / 8.0), ZW);
  endfunction

  // one candidate of the given kind
  function automatic cand_t make_cand(stim_e kind, const_bank_t c, int region, int slot);
    cand_t cand;
    longint rinv, phi0, tanl, z0, radius;
    int signed phi, z, sign;
    int stype;

    cand = '0;
    if (kind == STIM_EMPTY) return cand;
    if (kind == STIM_MISS && $urandom_range(0, 5) == 0) return cand;

    stype = (kind == STIM_EDGE) ? int'($urandom_range(0, NumSeedTypesMax - 1)) :
        int'($urandom_range(0, 1));
    if (kind == STIM_EDGE && slot == 0) stype = 0;
    cand.valid = 1'b1;
    cand.cid.region = RegionW'(region);
    cand.cid.stype = TypeW'(stype);
    cand.cid.index = SeedIdxW'(slot);

    case (kind)
      STIM_REAL, STIM_MISS: begin
        rinv = urange(-40000, 40000);
        phi0 = urange(0, 65535);
        tanl = urange(-25000, 25000);
        z0 = urange(-9000, 9000);
        cand.par.rinv = ParW'(clip(rinv + urange(-300, 300), ParW));
        cand.par.phi0 = ParW'(clip(phi0 + urange(-40, 40), ParW));
        cand.par.tanl = ParW'(clip(tanl + urange(-300, 300), ParW));
        cand.par.z0 = ParW'(clip(z0 + urange(-200, 200), ParW));
        cand.hit = (kind == STIM_REAL) ? '1 : NumLayers'($urandom);
        for (int l = 0; l < NumLayers; l++) begin
          radius = longint'(c.radius[l]);
          if (cand.hit[l]) begin
            on_circle(rinv, phi0, tanl, z0, radius, phi, z);
            phi = clip(phi + urange(-2, 2), PhiStoredW);
            z = clip(z + urange(-60, 60), ZW);
            cand.stub[l] = make_stub(phi, z, int'(radius) + urange(-4, 4));
          end
        end
      end
      STIM_CIRCLE: begin
        sign = (slot % 2 == 0) ? 1 : -1;
        phi0 = urange(0, 65535);
        tanl = urange(-25000, 25000);
        z0   = urange(-9000, 9000);
        case (slot / 4)
          // one update in L6 at the pT cut
          0: begin
            rinv = sign * longint'(c.rinv_max[stype]);
            cand.hit = NumLayers'(1 << (NumLayers - 1));
          end
          // largest rinv and tanl, the prediction saturates
          1: begin
            rinv = (slot % 2 == 0) ? (1 << (ParW - 1)) - 1 : -(1 << (ParW - 1));
            tanl = (slot % 4 < 2) ? rinv : -rinv - 1;
            cand.hit = (slot % 4 == 0) ? NumLayers'(1 << (NumLayers - 1)) :
                (slot % 4 == 2) ? NumLayers'(1) : '1;
          end
          // six stubs of a low-pT helix
          default: begin
            rinv = sign * (longint'(c.rinv_max[stype]) - urange(0, 4000));
            cand.hit = '1;
          end
        endcase
        cand.par.rinv = ParW'(rinv);
        cand.par.phi0 = ParW'(phi0);
        cand.par.tanl = ParW'(tanl);
        cand.par.z0   = ParW'(z0);
        for (int l = 0; l < NumLayers; l++) begin
          if (cand.hit[l]) begin
            if (slot / 4 == 1) begin
              radius = (slot % 4 == 1) ? longint'(c.radius[l]) : (1 << RadiusW) - 1;
              phi = urange(-32768, 32767);
              z = urange(-16384, 16383);
            end else begin
              radius = longint'(c.radius[l]);
              on_circle(rinv, phi0, tanl, z0, radius, phi, z);
              if (slot % 4 != 3) begin
                phi = clip(phi + urange(-1, 1), PhiStoredW);
                z   = clip(z + urange(-10, 10), ZW);
              end
            end
            cand.stub[l] = make_stub(phi, z, int'(radius));
          end
        end
      end
      STIM_SAT: begin
        cand.par.rinv = ParW'(pick4(-(1 << 17), (1 << 17) - 1, 0, urange(-50000, 50000)));
        cand.par.phi0 = ParW'(pick4(-(1 << 17), (1 << 17) - 1, 0, urange(-1000, 70000)));
        cand.par.tanl = ParW'(pick4(-(1 << 17), (1 << 17) - 1, 0, urange(-40000, 40000)));
        cand.par.z0 = ParW'(pick4(-(1 << 17), (1 << 17) - 1, 0, urange(-10000, 10000)));
        cand.hit = NumLayers'($urandom);
        for (int l = 0; l < NumLayers; l++) begin
          if (cand.hit[l]) begin
            cand.stub[l] = make_stub(
                pick4(
                    -32768, 32767, 0, urange(-16384, 32767)
                ),
                pick4(
                    -16384, 16383, 0, urange(-16384, 16383)
                ),
                pick4(
                    0, 4095, 1, urange(0, 4095))
            );
          end
        end
      end
      STIM_EDGE: begin
        cand.par.rinv = ParW'(urange(-1000, 1000));
        cand.par.phi0 = ParW'(urange(0, 65535));
        cand.par.tanl = ParW'(urange(-1000, 1000));
        cand.par.z0   = ParW'(urange(-1000, 1000));
        if ($urandom_range(0, 1) == 0) begin
          cand.hit = NumLayers'(1 << $urandom_range(0, NumLayers - 1));
        end else begin
          cand.hit = NumLayers'($urandom);
        end
        // seed type 0 with one L1 hit at r = 0 gives det = 1 under the edge constants
        if (slot == 0) cand.hit = NumLayers'(1);
        for (int l = 0; l < NumLayers; l++) begin
          if (cand.hit[l]) begin
            cand.stub[l] = make_stub(urange(-16384, 32767), urange(-2000, 2000),
                                     (stype < 7) ? 0 : urange(0, 4095));
          end
        end
      end
      default: begin
        cand.par.rinv = ParW'($urandom);
        cand.par.phi0 = ParW'($urandom);
        cand.par.tanl = ParW'($urandom);
        cand.par.z0 = ParW'($urandom);
        cand.hit = NumLayers'($urandom);
        for (int l = 0; l < NumLayers; l++) begin
          if (cand.hit[l]) begin
            cand.stub[l] = make_stub(int'($urandom), int'($urandom), int'($urandom));
          end
        end
      end
    endcase
    return cand;
  endfunction

endpackage
