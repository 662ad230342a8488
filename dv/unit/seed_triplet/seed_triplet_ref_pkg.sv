package seed_triplet_ref_pkg;

  import gct_pkg::*;

  localparam longint ParMax = (longint'(1) <<< (ParW - 1)) - 1;
  localparam longint ParMin = -(longint'(1) <<< (ParW - 1));
  localparam int LastIssue = 47;
  localparam int RegionPhi = 16384;
  localparam int Lates = 4;

  typedef struct {
    int    count;
    stub_t entry[MemDepth];
  } page_t;

  // constants of one triplet type in one bank
  typedef struct {
    int pair_dphi;
    int pair_dz;
    int gap_base;
    int rinv_max;
    int z0_max;
    int gap_recip[GapEntries];
    int trip_dphi;
    int trip_dz;
    int d0_max;
    int d0_gain;
    int rinv_corr;
    int phi0_corr;
    int radius;
  } trip_cfg_t;

  // one triplet seed as the specification gives it, late when its pair of two primary copies
  // took an upper-band third stub
  typedef struct {
    seed3_t seed;
    int     issue;
    bit     late;
  } ref_seed_t;

  // case counts, so that the bench can prove that each directed case was reached
  typedef struct {
    int pairs;
    int pair_edge_in;
    int pair_edge_out;
    int issued;
    int confirmed;
    int passed;
    int phi_edge_in;
    int phi_edge_out;
    int z_edge_in;
    int z_edge_out;
    int ties;
    int d0_sat;
    int rinv_sat;
    int e3_sat;
    int d0_cut_edge_in;
    int d0_cut_edge_out;
    int third_lower_skipped;
    int third_upper_passed_over;
    int late_passed;
    int late_dropped;
    int late_full;
  } ref_cases_t;

  typedef struct {
    int         seeds;
    ref_seed_t  seed[SeedsPerEngine];
    int         pair_trunc;
    int         sbuf_trunc;
    ref_cases_t cases;
  } ref_result_t;

  function automatic longint sat(longint value);
    if (value > ParMax) begin
      return ParMax;
    end
    if (value < ParMin) begin
      return ParMin;
    end
    return value;
  endfunction

  function automatic longint magnitude(longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic longint phi_of(stub_t stub);
    return longint'($signed(stub.phi));
  endfunction

  function automatic longint z_of(stub_t stub);
    return longint'($signed(stub.z));
  endfunction

  function automatic longint r_of(stub_t stub);
    return longint'(stub.r);
  endfunction

  // a secondary copy of the region above, and one of the region below
  function automatic bit upper_copy(stub_t stub);
    return !stub.primary && phi_of(stub) >= RegionPhi;
  endfunction

  function automatic bit lower_copy(stub_t stub);
    return !stub.primary && phi_of(stub) < 0;
  endfunction

  // copies that pairs and triplets take
  function automatic bit taken(stub_t stub);
    return stub.primary || upper_copy(stub);
  endfunction

  // pair helix of the tracklet arithmetic
  function automatic helix5_t pair_helix(stub_t a, stub_t b, trip_cfg_t cfg);
    helix5_t par;
    longint  dr;
    longint  idx;
    longint  inv;
    longint  rinv;
    longint  tanl;
    dr = r_of(b) - r_of(a);
    idx = dr - cfg.gap_base;
    idx = (idx < 0) ? 0 : (idx > GapEntries - 1) ? GapEntries - 1 : idx;
    inv = cfg.gap_recip[idx];
    rinv = sat((-((phi_of(b) - phi_of(a)) * inv)) >>> 10);
    tanl = sat(((z_of(b) - z_of(a)) * inv) >>> 12);
    par.rinv = ParW'(rinv);
    par.tanl = ParW'(tanl);
    par.phi0 = ParW'(sat((phi_of(a) <<< 2) + ((rinv * r_of(a)) >>> 12)));
    par.z0 = ParW'(sat((z_of(a) <<< 3) - ((tanl * r_of(a)) >>> 9)));
    par.d0 = '0;
    return par;
  endfunction

  function automatic longint phi_window(helix5_t par, trip_cfg_t cfg);
    return sat(longint'($signed(par.phi0)) - ((longint'($signed(par.rinv)) * cfg.radius) >>> 12));
  endfunction

  function automatic longint z_window(helix5_t par, trip_cfg_t cfg);
    return sat(longint'($signed(par.z0)) + ((longint'($signed(par.tanl)) * cfg.radius) >>> 9));
  endfunction

  // outer copies of the three visit groups
  function automatic bit group_takes(int group, stub_t outer);
    case (group)
      1: return outer.primary;
      2: return taken(outer);
      default: return upper_copy(outer);
    endcase
  endfunction

  function automatic bit pair_fits(stub_t inner, stub_t outer, trip_cfg_t cfg);
    return magnitude(phi_of(outer) - phi_of(inner)) <= cfg.pair_dphi &&
        magnitude(z_of(outer) - z_of(inner)) <= cfg.pair_dz;
  endfunction

  // the whole engine for one event
  function automatic ref_result_t run_triplet(page_t inner, page_t outer, page_t third,
                                              trip_cfg_t cfg);
    ref_result_t result;
    int          last_issue;
    int          order      [$];
    int          group      [$];
    ref_seed_t   waiting    [$];
    result = '{default: 0};
    last_issue = 0;

    // visits: the primary inner copies with the primary outer copies, the upper-band inner
    // copies with the primary and upper-band outer copies, then the primary inner copies that
    // pair with an upper-band outer copy, with the upper-band outer copies
    for (int i = 0; i < inner.count; i++) begin
      if (inner.entry[i].primary) begin
        order.push_back(i);
        group.push_back(1);
      end
    end
    for (int i = 0; i < inner.count; i++) begin
      if (upper_copy(inner.entry[i])) begin
        order.push_back(i);
        group.push_back(2);
      end
    end
    for (int i = 0; i < inner.count; i++) begin
      bit found;
      found = 1'b0;
      for (int j = 0; j < outer.count; j++) begin
        found |= upper_copy(outer.entry[j]) && pair_fits(inner.entry[i], outer.entry[j], cfg);
      end
      if (inner.entry[i].primary && found) begin
        order.push_back(i);
        group.push_back(3);
      end
    end

    foreach (order[position]) begin
      int i;
      i = order[position];
      for (int j = 0; j < outer.count; j++) begin
        helix5_t par;
        longint  phi_w;
        longint  z_w;
        int      best;
        longint  best_offset;
        bit      best_late;
        int      issue;
        longint  pair_phi;
        longint  pair_z;
        bit      primary_pair;
        if (!group_takes(group[position], outer.entry[j])) begin
          continue;
        end
        primary_pair = group[position] == 1;
        pair_phi = magnitude(phi_of(outer.entry[j]) - phi_of(inner.entry[i]));
        pair_z = magnitude(z_of(outer.entry[j]) - z_of(inner.entry[i]));
        if ((pair_phi == cfg.pair_dphi + 1 && pair_z <= cfg.pair_dz)
            || (pair_z == cfg.pair_dz + 1 && pair_phi <= cfg.pair_dphi)) begin
          result.cases.pair_edge_out++;
        end
        if (pair_phi > cfg.pair_dphi || pair_z > cfg.pair_dz) begin
          continue;
        end
        if (pair_phi == cfg.pair_dphi || pair_z == cfg.pair_dz) begin
          result.cases.pair_edge_in++;
        end

        // issue recurrence
        issue = position + 1;
        if (result.cases.pairs > 0 && last_issue + 1 > issue) begin
          issue = last_issue + 1;
        end
        last_issue = issue;
        result.cases.pairs++;
        if (issue > LastIssue) begin
          continue;
        end
        result.cases.issued++;

        // third layer: the primary and upper-band copies, and for a pair of two primary copies
        // an upper-band copy only when the window holds no primary copy
        par = pair_helix(inner.entry[i], outer.entry[j], cfg);
        phi_w = phi_window(par, cfg);
        z_w = z_window(par, cfg);
        best = -1;
        best_offset = 0;
        best_late = 1'b0;
        for (int c = 0; c < third.count; c++) begin
          longint phi_offset;
          longint z_offset;
          bit     phi_in;
          bit     z_in;
          bit     late;
          bit     ahead;
          phi_offset = magnitude((phi_of(third.entry[c]) <<< 2) - phi_w);
          z_offset = magnitude((z_of(third.entry[c]) <<< 3) - z_w);
          phi_in = phi_offset <= cfg.trip_dphi;
          z_in = z_offset <= cfg.trip_dz;
          if (!taken(third.entry[c])) begin
            result.cases.third_lower_skipped += (phi_in && z_in) ? 1 : 0;
            continue;
          end
          late = primary_pair && upper_copy(third.entry[c]);
          if (phi_offset == cfg.trip_dphi && z_in) begin
            result.cases.phi_edge_in++;
          end
          if (phi_offset == cfg.trip_dphi + 1 && z_in) begin
            result.cases.phi_edge_out++;
          end
          if (z_offset == cfg.trip_dz && phi_in) begin
            result.cases.z_edge_in++;
          end
          if (z_offset == cfg.trip_dz + 1 && phi_in) begin
            result.cases.z_edge_out++;
          end
          if (!(phi_in && z_in)) begin
            continue;
          end
          if (best >= 0 && late != best_late) begin
            result.cases.third_upper_passed_over++;
          end
          if (best >= 0 && late == best_late && phi_offset == best_offset) begin
            result.cases.ties++;
          end
          ahead = (late == best_late) ? phi_offset < best_offset : best_late;
          if (best < 0 || ahead) begin
            best = c;
            best_offset = phi_offset;
            best_late = late;
          end
        end
        if (best < 0) begin
          continue;
        end
        result.cases.confirmed++;

        // triplet helix and cuts
        begin
          stub_t     c;
          longint    line;
          longint    e3_raw;
          longint    e3;
          longint    d0_raw;
          longint    d0;
          longint    rinv_raw;
          longint    rinv;
          longint    phi0;
          ref_seed_t out;
          c = third.entry[best];
          line =
              sat(longint'($signed(par.phi0)) - ((longint'($signed(par.rinv)) * r_of(c)) >>> 12));
          e3_raw = (phi_of(c) <<< 2) - line;
          e3 = sat(e3_raw);
          d0_raw = (-(e3 * cfg.d0_gain)) >>> 10;
          d0 = sat(d0_raw);
          rinv_raw = longint'($signed(par.rinv)) + ((d0 * cfg.rinv_corr) >>> 12);
          rinv = sat(rinv_raw);
          phi0 = sat(longint'($signed(par.phi0)) + ((d0 * cfg.phi0_corr) >>> 12));
          if (e3 != e3_raw) begin
            result.cases.e3_sat++;
          end
          if (d0 != d0_raw) begin
            result.cases.d0_sat++;
          end
          if (rinv != rinv_raw) begin
            result.cases.rinv_sat++;
          end
          if (magnitude(d0) == cfg.d0_max) begin
            result.cases.d0_cut_edge_in++;
          end
          if (magnitude(d0) == cfg.d0_max + 1) begin
            result.cases.d0_cut_edge_out++;
          end
          if (magnitude(
                  rinv
              ) > cfg.rinv_max || magnitude(
                  longint'($signed(par.z0))
              ) > cfg.z0_max || magnitude(
                  d0
              ) > cfg.d0_max) begin
            continue;
          end
          result.cases.passed++;
          out.seed.par.rinv = ParW'(rinv);
          out.seed.par.phi0 = ParW'(phi0);
          out.seed.par.tanl = par.tanl;
          out.seed.par.z0 = par.z0;
          out.seed.par.d0 = D0W'(d0);
          out.seed.inner_addr = AddrW'(i);
          out.seed.outer_addr = AddrW'(j);
          out.seed.third_addr = AddrW'(best);
          out.issue = issue;
          out.late = best_late;

          // late triplets wait, the first four of them
          if (best_late) begin
            result.cases.late_passed++;
            if (waiting.size() < Lates) begin
              waiting.push_back(out);
            end else begin
              result.cases.late_dropped++;
              result.sbuf_trunc++;
            end
            continue;
          end
          if (result.seeds == SeedsPerEngine) begin
            result.sbuf_trunc++;
            continue;
          end
          result.seed[result.seeds] = out;
          result.seeds++;
        end
      end
    end

    // the waiting late triplets after every other one
    foreach (waiting[k]) begin
      if (result.seeds == SeedsPerEngine) begin
        result.cases.late_full++;
        result.sbuf_trunc++;
        continue;
      end
      result.seed[result.seeds] = waiting[k];
      result.seeds++;
    end
    result.pair_trunc = result.cases.pairs - result.cases.issued;
    return result;
  endfunction

endpackage
