package tb_rules_pkg;

  import gct_pkg::*;
  import tb_pkg::*;

  localparam longint unsigned RecipOne = 1 << RecipW;
  localparam int unsigned Chi2LayerMax = (1 << Chi2LayerW) - 1;
  localparam int unsigned Chi2Max = (1 << Chi2W) - 1;
  localparam int unsigned CountMax = (1 << CntW) - 1;

  typedef enum {
    COPY_PRIMARY,
    COPY_LOWER,
    COPY_UPPER
  } copy_class_e;

  typedef struct {
    longint phi;
    longint z;
    longint r;
    int unsigned link;
    int unsigned cycle;
    bit primary;
  } rule_stub_t;

  typedef struct {
    longint raw[4];
    longint par[4];
  } rule_helix_t;

  typedef struct {
    int unsigned region;
    int unsigned stype;
    int unsigned index;
    longint par[4];
    logic [NumLayers-1:0] hit;
    rule_stub_t stub[NumLayers];
    int unsigned chi2;
  } rule_track_t;

  function automatic copy_class_e copy_class(rule_stub_t copy);
    if (copy.primary) return COPY_PRIMARY;
    return copy.phi < 0 ? COPY_LOWER : COPY_UPPER;
  endfunction

  function automatic longint sat(longint value, int unsigned width);
    longint high;
    high = (longint'(1) <<< (width - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    return value < low ? low : value > high ? high : value;
  endfunction

  function automatic longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  function automatic int bitlen(longint value);
    int count;
    count = 0;
    while (value > 0) begin
      count++;
      value = value >>> 1;
    end
    return count;
  endfunction

  function automatic longint shl(longint value, int amount);
    return amount >= 0 ? value <<< amount : value >>> (-amount);
  endfunction

  // tracklet of an inner and an outer stored stub, before and after saturation
  function automatic rule_helix_t tracklet(const_bank_t bank, int unsigned stype, rule_stub_t inner,
                                           rule_stub_t outer);
    rule_helix_t helix;
    longint index;
    longint inv;
    index = clamp(outer.r - inner.r - longint'(bank.gap_base[stype]), 0, GapEntries - 1);
    inv = longint'(bank.gap_recip[stype][index]);
    helix.raw[0] = (-((outer.phi - inner.phi) * inv)) >>> 10;
    helix.par[0] = sat(helix.raw[0], ParW);
    helix.raw[2] = ((outer.z - inner.z) * inv) >>> 12;
    helix.par[2] = sat(helix.raw[2], ParW);
    helix.raw[1] = inner.phi * 4 + ((helix.par[0] * inner.r) >>> 12);
    helix.par[1] = sat(helix.raw[1], ParW);
    helix.raw[3] = inner.z * 8 - ((helix.par[2] * inner.r) >>> 9);
    helix.par[3] = sat(helix.raw[3], ParW);
    return helix;
  endfunction

  function automatic bit passes_cuts(const_bank_t bank, int unsigned stype, longint par[4]);
    return magnitude(par[0]) <= longint'(bank.rinv_max[stype]) &&
        magnitude(par[3]) <= longint'(bank.z0_max[stype]);
  endfunction

  function automatic int unsigned memory_index(int unsigned layer, bit plus);
    return layer < 2 ? 2 * layer + int'(plus) : layer + 2;
  endfunction

  function automatic longint cov(longint p[4][4], int unsigned i, int unsigned j);
    return i <= j ? p[i][j] : p[j][i];
  endfunction

  function automatic longint comb(longint v1, longint v2, longint g1, longint g2, int f1, int f2,
                                  int n, int shift, int unsigned inner, int unsigned width);
    return sat(sat(shl(v1 * g1, f1 - n + shift), inner) + sat(shl(v2 * g2, f2 - n + shift), inner),
               width);
  endfunction

  // one Kalman update of a thread, steps 1 to 12 of the fit arithmetic
  function automatic int unsigned fit_layer(const_bank_t bank, int unsigned layer, ref longint x[4],
                                            ref longint p[4][4], input rule_stub_t hit,
                                            output longint raw, output int unsigned saturated);
    longint r, m1, m2, a, b, q, h1, h2, w, p1, p2, e1, e2;
    longint c1[4];
    longint c2[4];
    longint s11, s12, s22, det, d, y0, t, u, y1;
    longint g[3];
    int f[3];
    longint adj[3];
    longint k1[4];
    longint k2[4];
    longint w1, w2;
    longint updated[4][4];
    int unsigned chi2;
    int n;

    saturated = 0;
    r = hit.r;
    m1 = hit.phi * 4;
    m2 = hit.z * 8;

    a = (x[0] * r + 2048) >>> 12;
    b = (x[2] * r + 256) >>> 9;
    q = (a * a + (1 << 17)) >>> 18;
    h2 = (175797 * q + (1 << 15)) >>> 16;
    h1 = ((119696 + h2) * q + (1 << 15)) >>> 16;
    w = ((107802 + h1) * q + (1 << 15)) >>> 16;
    p1 = sat(x[1] - a - ((a * w + (1 << 17)) >>> 18), ParW);
    p2 = sat(x[3] + b + ((b * w + (1 << 17)) >>> 18), ParW);
    e1 = sat(m1 - p1, ParW);
    e2 = sat(m2 - p2, ParW);

    for (int unsigned i = 0; i < 4; i++) begin
      c1[i] = sat(cov(p, i, 1) - ((cov(p, i, 0) * r) >>> 12), CovW);
      c2[i] = sat(cov(p, i, 3) + ((cov(p, i, 2) * r) >>> 9), CovW);
    end

    s11 = sat(c1[1] - ((c1[0] * r) >>> 12) + longint'(bank.var_phi[layer]), CovW);
    s12 = sat(c2[1] - ((c2[0] * r) >>> 12), CovW);
    s22 = sat(c2[3] + ((c2[2] * r) >>> 9) + longint'(bank.var_z[layer]), CovW);
    det = s11 * s22 - s12 * s12;
    if (det <= 0) begin
      raw = Chi2LayerMax;
      return Chi2LayerMax;
    end

    n  = bitlen(det);
    d  = shl(det, 18 - n);
    y0 = longint'(bank.fit_recip[(d>>>9)&255]);
    t  = (d * y0) >>> 17;
    u  = clamp(RecipOne - t, 0, RecipOne - 1);
    y1 = (y0 * u + (1 << 16)) >>> 17;
    if (y1 > RecipOne - 1) y1 = RecipOne - 1;

    adj = '{s22, -s12, s11};
    foreach (adj[index]) begin
      if (adj[index] == 0) begin
        g[index] = 0;
        f[index] = 0;
      end else begin
        f[index] = bitlen(magnitude(adj[index])) - 17;
        g[index] = sat((shl(adj[index], -f[index]) * y1) >>> 17, ParW);
      end
    end

    // g and f index 0, 1, 2 for the entries 11, 12, 22
    for (int unsigned j = 0; j < 4; j++) begin
      k1[j] = comb(c1[j], c2[j], g[0], g[1], f[0], f[1], n, 14, 20, ParW);
      k2[j] = comb(c1[j], c2[j], g[1], g[2], f[1], f[2], n, 14, 20, ParW);
    end
    w1   = comb(e1, e2, g[0], g[1], f[0], f[1], n, 21, 26, 24);
    w2   = comb(e1, e2, g[1], g[2], f[1], f[2], n, 21, 26, 24);
    raw  = (e1 * w1 + e2 * w2) >>> 14;
    chi2 = int'(clamp(raw, 0, Chi2LayerMax));

    for (int unsigned j = 0; j < 4; j++) begin
      longint value;
      value = x[j] + ((k1[j] * e1 + k2[j] * e2 + 4096) >>> 13);
      if (value != sat(value, ParW)) saturated++;
      x[j] = sat(value, ParW);
    end
    for (int unsigned i = 0; i < 4; i++) begin
      for (int unsigned j = i; j < 4; j++) begin
        updated[i][j] = sat(p[i][j] - ((c1[i] * k1[j] + c2[i] * k2[j]) >>> 13), CovW);
      end
    end
    for (int unsigned i = 0; i < 4; i++) begin
      for (int unsigned j = i; j < 4; j++) p[i][j] = updated[i][j];
    end
    return chi2;
  endfunction

  // one event from its accepted stubs to its words, by the closed-form rules
  class tb_rules_event;
    const_bank_t bank;
    logic [TagW-1:0] tag;
    int unsigned number;
    logic [NumLinks-1:0] link_err;

    // router
    int unsigned port_trunc[NumMems];
    int unsigned budget_trunc[NumMems];
    int unsigned unrouted;
    rule_stub_t stored[NumMems][$];

    // seeding and matching
    int unsigned pair_trunc[NumRegions][NumSeedTypes];
    int unsigned sbuf_trunc[NumRegions][NumSeedTypes];
    int unsigned match_trunc[NumRegions][NumSeedTypes];
    int unsigned fit_trunc[NumRegions][NumSeedTypes];
    rule_helix_t seed_helix[NumRegions][NumSeedTypes][$];
    int unsigned seed_inner[NumRegions][NumSeedTypes][$];
    int unsigned seed_outer[NumRegions][NumSeedTypes][$];
    int unsigned passes[NumRegions];

    // admission to output
    int unsigned guests[NumRegions];
    int unsigned merges[NumRegions];
    int unsigned dup_removed[NumRegions];
    int unsigned cap_drops[NumRegions];
    int unsigned overflow;
    int unsigned chi2_clamped;
    int unsigned x_saturated;
    rule_track_t cands[$];
    rule_track_t fitted[$];
    rule_track_t sent[$];

    function new(const_bank_t bank, logic [TagW-1:0] tag, int unsigned number);
      this.bank = bank;
      this.tag = tag;
      this.number = number;
      link_err = '0;
    endfunction

    // copies of every stub of the passed links in (arrival cycle, class, link) order, the bands
    // sharing the ports that the primary copies leave
    function void route(tb_event event_item);
      int index_at[NumLinks][SlotCycles];
      int unsigned band[NumMems][3];
      foreach (index_at[link, cycle]) index_at[link][cycle] = -1;
      foreach (band[mem, kind]) band[mem][kind] = 0;
      foreach (event_item.stubs[index]) begin
        index_at[event_item.stubs[index].link][event_item.stubs[index].cycle] = index;
      end
      for (int unsigned cycle = 0; cycle < SlotCycles; cycle++) begin
        int unsigned primaries[NumMems];
        int unsigned rank[NumMems][3];
        rule_stub_t items[3][$];
        int unsigned mems[3][$];
        foreach (primaries[mem]) primaries[mem] = 0;
        foreach (rank[mem, kind]) rank[mem][kind] = 0;

        for (int unsigned link = 0; link < NumLinks; link++) begin
          stub_word_t word;
          int unsigned home;
          longint local_phi;
          int unsigned regions[$];
          longint phis[$];
          copy_class_e kinds[$];
          int unsigned indices[$];
          if (index_at[link][cycle] < 0 || link_err[link]) continue;
          word = event_item.stubs[index_at[link][cycle]].word;
          if (word.layer >= NumLayers) begin
            unrouted++;
            continue;
          end

          // regions
          home = word.phi[PhiW-1:PhiLocalW];
          local_phi = longint'(word.phi[PhiLocalW-1:0]);
          regions.push_back(home);
          phis.push_back(local_phi);
          kinds.push_back(COPY_PRIMARY);
          if (local_phi < longint'(bank.edge_band)) begin
            regions.push_back((home + NumRegions - 1) % NumRegions);
            phis.push_back(local_phi + (1 << PhiLocalW));
            kinds.push_back(COPY_UPPER);
          end
          if (local_phi >= (1 << PhiLocalW) - longint'(bank.edge_band)) begin
            regions.push_back((home + 1) % NumRegions);
            phis.push_back(local_phi - (1 << PhiLocalW));
            kinds.push_back(COPY_LOWER);
          end

          // memories within a region
          if (word.layer < 2) begin
            if (longint'($signed(word.z)) < longint'(bank.z_band))
              indices.push_back(memory_index(word.layer, 0));
            if (longint'($signed(word.z)) >= -longint'(bank.z_band))
              indices.push_back(memory_index(word.layer, 1));
          end else begin
            indices.push_back(memory_index(word.layer, 0));
          end

          foreach (regions[copy]) begin
            foreach (indices[half]) begin
              rule_stub_t item;
              item.phi = phis[copy];
              item.z = longint'($signed(word.z));
              item.r = longint'(word.r);
              item.link = link;
              item.cycle = cycle;
              item.primary = kinds[copy] == COPY_PRIMARY;
              items[kinds[copy]].push_back(item);
              mems[kinds[copy]].push_back(MemsPerRegion * regions[copy] + indices[half]);
            end
          end
        end

        foreach (mems[COPY_PRIMARY][copy]) primaries[mems[COPY_PRIMARY][copy]]++;
        foreach (items[kind]) begin
          foreach (items[kind][copy]) begin
            int unsigned mem;
            int unsigned free;
            int unsigned ports;
            mem  = mems[kind][copy];
            free = primaries[mem] >= PortLimit ? 0 : PortLimit - primaries[mem];
            case (kind)
              COPY_PRIMARY: ports = PortLimit;
              COPY_LOWER: ports = (free + 1) / 2;
              default: ports = free / 2;
            endcase
            if (rank[mem][kind] >= ports) port_trunc[mem]++;
            else if (stored[mem].size() >= MemDepth) budget_trunc[mem]++;
            else if (kind != COPY_PRIMARY && band[mem][kind] >= BandLimit) budget_trunc[mem]++;
            else begin
              stored[mem].push_back(items[kind][copy]);
              band[mem][kind]++;
            end
            rank[mem][kind]++;
          end
        end
      end
    endfunction

    function bit compatible(int unsigned stype, rule_stub_t inner, rule_stub_t outer);
      return magnitude(outer.phi - inner.phi) <= longint'(bank.pair_dphi[stype]) &&
          magnitude(outer.z - inner.z) <= longint'(bank.pair_dz[stype]);
    endfunction

    // compatible pairs, the issue deadline, the tracklet, the cuts and the seed buffer
    function void seed();
      for (int unsigned region = 0; region < NumRegions; region++) begin
        for (int unsigned stype = 0; stype < NumSeedTypes; stype++) begin
          int unsigned inner_mem;
          int unsigned outer_mem;
          longint last_issue;
          int unsigned visits[$];
          int unsigned groups[$];
          bit any;
          bit plus;
          plus = SeedLayers[stype].half == HalfPlus;
          inner_mem = MemsPerRegion * region + memory_index(SeedLayers[stype].inner, plus);
          outer_mem = MemsPerRegion * region + memory_index(SeedLayers[stype].outer, plus);
          any = 1'b0;
          last_issue = 0;

          // primary inner copies with the primary outer copies
          visits.delete();
          groups.delete();
          foreach (stored[inner_mem][address]) begin
            if (copy_class(stored[inner_mem][address]) != COPY_PRIMARY) continue;
            visits.push_back(address);
            groups.push_back(0);
          end

          // upper-band inner copies with the primary and upper-band outer copies
          foreach (stored[inner_mem][address]) begin
            if (copy_class(stored[inner_mem][address]) != COPY_UPPER) continue;
            visits.push_back(address);
            groups.push_back(1);
          end

          // primary inner copies again, where they pair with an upper-band outer copy
          foreach (stored[inner_mem][address]) begin
            bit found;
            if (copy_class(stored[inner_mem][address]) != COPY_PRIMARY) continue;
            found = 1'b0;
            foreach (stored[outer_mem][outer]) begin
              rule_stub_t b;
              b = stored[outer_mem][outer];
              if (copy_class(b) == COPY_UPPER && compatible(stype, stored[inner_mem][address], b))
                found = 1'b1;
            end
            if (!found) continue;
            visits.push_back(address);
            groups.push_back(2);
          end

          foreach (visits[visit]) begin
            int unsigned inner;
            inner = visits[visit];
            foreach (stored[outer_mem][outer]) begin
              rule_stub_t a;
              rule_stub_t b;
              longint issue;
              rule_helix_t helix;
              a = stored[inner_mem][inner];
              b = stored[outer_mem][outer];
              if (copy_class(b) == COPY_LOWER) continue;
              if (groups[visit] == 0 && copy_class(b) != COPY_PRIMARY) continue;
              if (groups[visit] == 2 && copy_class(b) != COPY_UPPER) continue;
              if (!compatible(stype, a, b)) continue;
              issue = any && last_issue + 1 > visit + 1 ? last_issue + 1 : visit + 1;
              any = 1'b1;
              last_issue = issue;
              if (issue > PairLastIssue) begin
                pair_trunc[region][stype]++;
                continue;
              end
              helix = tracklet(bank, stype, a, b);
              if (!passes_cuts(bank, stype, helix.par)) continue;
              if (seed_helix[region][stype].size() >= SeedsPerEngine) begin
                sbuf_trunc[region][stype]++;
                continue;
              end
              seed_helix[region][stype].push_back(helix);
              seed_inner[region][stype].push_back(inner);
              seed_outer[region][stype].push_back(outer);
            end
          end
        end
      end
    endfunction

    // every eligible seed is granted, so the grant order does not matter
    function void match();
      foreach (passes[region]) passes[region] = 0;
      for (int unsigned region = 0; region < NumRegions; region++) begin
        for (int unsigned stype = 0; stype < NumSeedTypes; stype++) begin
          int unsigned eligible;
          eligible = seed_helix[region][stype].size();
          if (eligible > bank.match_quota[region][stype])
            eligible = bank.match_quota[region][stype];
          match_trunc[region][stype] = seed_helix[region][stype].size() - eligible;
          passes[region] += (eligible + SeedsPerPass - 1) / SeedsPerPass;
          for (int unsigned index = 0; index < eligible; index++) begin
            rule_track_t cand;
            int unsigned matched;
            bit plus;
            plus = SeedLayers[stype].half == HalfPlus;
            cand.region = region;
            cand.stype = stype;
            cand.index = index;
            foreach (cand.par[k]) cand.par[k] = seed_helix[region][stype][index].par[k];
            cand.hit = '0;
            foreach (cand.stub[layer]) cand.stub[layer] = '{default: 0};
            cand.hit[SeedLayers[stype].inner] = 1'b1;
            cand.hit[SeedLayers[stype].outer] = 1'b1;
            cand.stub[SeedLayers[stype].inner] =
                stored[MemsPerRegion*region+memory_index(SeedLayers[stype].inner, plus)][
                seed_inner[region][stype][index]];
            cand.stub[SeedLayers[stype].outer] =
                stored[MemsPerRegion*region+memory_index(SeedLayers[stype].outer, plus)][
                seed_outer[region][stype][index]];

            // projections
            matched = 0;
            for (int unsigned layer = 0; layer < NumLayers; layer++) begin
              longint radius;
              longint phi_p;
              longint z_p;
              longint best;
              int unsigned mem;
              int found;
              if (!SeedLayers[stype].proj[layer]) continue;
              radius = longint'(bank.radius[layer]);
              phi_p = sat(cand.par[1] - ((cand.par[0] * radius) >>> 12), ParW);
              z_p = sat(cand.par[3] + ((cand.par[2] * radius) >>> 9), ParW);
              mem = MemsPerRegion * region + memory_index(layer, z_p >= 0);
              found = -1;
              best = 0;
              foreach (stored[mem][address]) begin
                longint dphi;
                dphi = magnitude(stored[mem][address].phi * 4 - phi_p);
                if (dphi > longint'(bank.win_phi[stype][layer]) || magnitude(
                        stored[mem][address].z * 8 - z_p
                    ) > longint'(bank.win_z[stype][layer]))
                  continue;
                if (found < 0 || dphi < best) begin
                  found = address;
                  best  = dphi;
                end
              end
              if (found < 0) continue;
              matched++;
              cand.hit[layer]  = 1'b1;
              cand.stub[layer] = stored[mem][found];
            end
            if (matched >= bank.min_layers) cands.push_back(cand);
          end
        end
      end
    endfunction

    function bit same_stubs(rule_track_t first, rule_track_t second);
      if (first.hit != second.hit) return 1'b0;
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        if (!first.hit[layer]) continue;
        if (first.stub[layer].link != second.stub[layer].link ||
            first.stub[layer].cycle != second.stub[layer].cycle)
          return 1'b0;
      end
      return 1'b1;
    endfunction

    function int unsigned shared_stubs(rule_track_t first, rule_track_t second);
      int unsigned count;
      count = 0;
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        if (first.hit[layer] && second.hit[layer] &&
            first.stub[layer].link == second.stub[layer].link &&
            first.stub[layer].cycle == second.stub[layer].cycle)
          count++;
      end
      return count;
    endfunction

    function longint unsigned cid_value(rule_track_t track);
      return (longint'(track.region) << (TypeW + SeedIdxW)) | (longint'(track.stype) << SeedIdxW) |
          longint'(track.index);
    endfunction

    function bit has_primary(rule_track_t cand);
      foreach (cand.hit[layer]) if (cand.hit[layer] && cand.stub[layer].primary) return 1'b1;
      return 1'b0;
    endfunction

    // guests, merges and quotas, then the fit of a thread with zero covariance
    function void admit_and_fit();
      for (int unsigned region = 0; region < NumRegions; region++) begin
        rule_track_t admitted[$];
        int unsigned taken[NumSeedTypes];
        admitted.delete();
        foreach (taken[stype]) taken[stype] = 0;

        foreach (cands[index]) begin
          rule_track_t cand;
          bit merged;
          cand = cands[index];
          if (cand.region != region) continue;
          if (!has_primary(cand)) begin
            guests[region]++;
            continue;
          end
          merged = 1'b0;
          foreach (admitted[other]) if (same_stubs(admitted[other], cand)) merged = 1'b1;
          if (merged) begin
            merges[region]++;
            continue;
          end
          if (taken[cand.stype] >= bank.fit_quota[region][cand.stype]) begin
            fit_trunc[region][cand.stype]++;
            continue;
          end
          taken[cand.stype]++;
          admitted.push_back(cand);
        end

        foreach (admitted[index]) begin
          rule_track_t track;
          int unsigned total;
          longint x[4];
          longint p[4][4];
          track = admitted[index];
          foreach (p[i, j]) p[i][j] = 0;
          for (int unsigned k = 0; k < 4; k++) begin
            x[k] = track.par[k];
            p[k][k] = longint'(bank.cov_init[track.stype][k]);
            if (p[k][k] > (1 << (CovW - 1)) - 1) p[k][k] = (1 << (CovW - 1)) - 1;
          end
          total = 0;
          for (int unsigned layer = 0; layer < NumLayers; layer++) begin
            longint raw;
            int unsigned saturated;
            if (!track.hit[layer]) continue;
            total += fit_layer(bank, layer, x, p, track.stub[layer], raw, saturated);
            if (raw > Chi2LayerMax) chi2_clamped++;
            x_saturated += saturated;
          end
          foreach (x[k]) track.par[k] = x[k];
          track.chi2 = total > Chi2Max ? Chi2Max : total;
          fitted.push_back(track);
        end
      end
    endfunction

    function longint unsigned rank_key(rule_track_t track);
      return (longint'(magnitude(track.par[0])) << CidW) | cid_value(track);
    endfunction

    function bit neighbours(int unsigned first, int unsigned second);
      return first == second || (first + 1) % NumRegions == second ||
          (second + 1) % NumRegions == first;
    endfunction

    // more hit layers, then a smaller chi-square, then a smaller canonical id
    function bit better(rule_track_t first, rule_track_t second);
      if ($countones(first.hit) != $countones(second.hit))
        return $countones(first.hit) > $countones(second.hit);
      if (first.chi2 != second.chi2) return first.chi2 < second.chi2;
      return cid_value(first) < cid_value(second);
    endfunction

    // duplicate removal over the pairs of each region and its neighbours, then ranking and caps
    function void select();
      rule_track_t kept[$];
      int unsigned per_region[NumRegions];
      int unsigned rest;
      foreach (fitted[index]) begin
        bit removed;
        removed = 1'b0;
        foreach (fitted[other]) begin
          if (other == index || !neighbours(fitted[other].region, fitted[index].region)) continue;
          if (shared_stubs(fitted[index], fitted[other]) < 2) continue;
          if (better(fitted[other], fitted[index])) removed = 1'b1;
        end
        if (removed) dup_removed[fitted[index].region]++;
        else kept.push_back(fitted[index]);
      end

      for (int index = 1; index < kept.size(); index++) begin
        rule_track_t item;
        int place;
        item  = kept[index];
        place = index;
        while (place > 0 && rank_key(
            kept[place-1]
        ) > rank_key(
            item
        )) begin
          kept[place] = kept[place-1];
          place--;
        end
        kept[place] = item;
      end
      foreach (per_region[region]) per_region[region] = 0;
      rest = 0;
      foreach (kept[index]) begin
        int unsigned region;
        region = kept[index].region;
        if (per_region[region] >= bank.region_cap[region]) begin
          per_region[region]++;
          cap_drops[region]++;
          continue;
        end
        per_region[region]++;
        if (rest >= MaxTracks) begin
          overflow++;
          continue;
        end
        rest++;
        sent.push_back(kept[index]);
      end
    endfunction

    function void run(tb_event event_item);
      route(event_item);
      seed();
      match();
      foreach (passes[region]) begin
        if (passes[region] > MatchPasses / NumRegions)
          fail("the rules do not follow the grant loop past the grants of a region");
      end
      admit_and_fit();
      select();
    endfunction

    // totals and words

    function int unsigned sum_mems(int unsigned counts[NumMems]);
      int unsigned total;
      total = 0;
      foreach (counts[mem]) total += counts[mem];
      return total;
    endfunction

    function int unsigned sum_engines(int unsigned counts[NumRegions][NumSeedTypes]);
      int unsigned total;
      total = 0;
      foreach (counts[region, stype]) total += counts[region][stype];
      return total;
    endfunction

    function int unsigned sum_regions(int unsigned counts[NumRegions]);
      int unsigned total;
      total = 0;
      foreach (counts[region]) total += counts[region];
      return total;
    endfunction

    function trunc_flags_t flags();
      trunc_flags_t value;
      value.router_port = sum_mems(port_trunc) != 0;
      value.router_budget = sum_mems(budget_trunc) != 0;
      value.seeding = sum_engines(pair_trunc) + sum_engines(sbuf_trunc) != 0;
      value.match = sum_engines(match_trunc) != 0;
      value.fit = sum_engines(fit_trunc) != 0;
      value.output_cap = sum_regions(cap_drops) + overflow != 0;
      return value;
    endfunction

    function logic [TrackW-1:0] header_word();
      header_word_t header;
      header = '0;
      header.tag = tag;
      header.number = EvtW'(number);
      header.count = 7'(sent.size());
      header.link_err = link_err;
      header.flags = flags();
      return header;
    endfunction

    function logic [TrackW-1:0] track_word(int unsigned index);
      track_word_t word;
      rule_track_t track;
      int unsigned hits;
      track = sent[index];
      hits = $countones(track.hit);
      word = '0;
      word.rinv = ParW'(track.par[0]);
      word.phi0 = ParW'(track.par[1]);
      word.tanl = ParW'(track.par[2]);
      word.z0 = ParW'(track.par[3]);
      word.chi2 = Chi2W'(track.chi2);
      word.hit = track.hit;
      word.quality = {
        track.chi2 <= bank.q_chi2_tight, track.chi2 <= bank.q_chi2_loose, hits >= bank.q_hits
      };
      word.cid = '{
          region: RegionW'(track.region),
          stype: TypeW'(track.stype),
          index: SeedIdxW'(track.index)
      };
      return word;
    endfunction

    function logic [CntW-1:0] count16(int unsigned value);
      return value > CountMax ? CntW'(CountMax) : CntW'(value);
    endfunction

    function void record(output logic [ReadoutW-1:0] words[ReadoutRecordWords]);
      readout_head_t   head;
      readout_counts_t counts;
      head = '0;
      head.kind = ReadoutKindEvent;
      head.tag = tag;
      head.number = EvtW'(number);
      head.link_err = link_err;
      head.count = 8'(sent.size());
      head.flags = flags();
      counts.router_port = count16(sum_mems(port_trunc));
      counts.router_budget = count16(sum_mems(budget_trunc));
      counts.pair = count16(sum_engines(pair_trunc));
      counts.seed_buffer = count16(sum_engines(sbuf_trunc));
      counts.match = count16(sum_engines(match_trunc));
      counts.guest = count16(sum_regions(guests));
      counts.merge = count16(sum_regions(merges));
      counts.fit = count16(sum_engines(fit_trunc));
      counts.dup_removed = count16(sum_regions(dup_removed));
      counts.region_cap = count16(sum_regions(cap_drops));
      counts.overflow = count16(overflow);
      counts.unrouted = unrouted > (1 << (CntW - 1)) - 1 ? '1 : (CntW - 1)'(unrouted);
      counts.page_drop = 1'b0;
      words[0] = head;
      {words[1], words[2], words[3]} = counts;
    endfunction
  endclass

  // words of one event and one readout record as seen on the ports
  class tb_port_event;
    longint unsigned first_cycle;
    logic [TrackW-1:0] words[$];
  endclass

  class tb_port_record;
    logic [ReadoutW-1:0] words[ReadoutRecordWords];
  endclass

endpackage
