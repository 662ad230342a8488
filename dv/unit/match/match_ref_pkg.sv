package match_ref_pkg;

  import gct_pkg::*;
  import gct_model_pkg::*;

  localparam int unsigned PassesPerReq = SeedsPerEngine / SeedsPerPass;

  function automatic longint sat(longint value, int unsigned width);
    longint hi;
    longint lo;
    hi = (longint'(1) <<< (width - 1)) - 1;
    lo = -(longint'(1) <<< (width - 1));
    return (value > hi) ? hi : (value < lo) ? lo : value;
  endfunction

  function automatic longint proj_phi(helix_t par, int unsigned radius);
    return sat(longint'(par.phi0) - ((longint'(par.rinv) * longint'(radius)) >>> 12), ParW);
  endfunction

  // phi projection of the displaced build, with the d0 term
  function automatic longint proj_phi5(helix_t par, int unsigned radius, longint d0,
                                       int unsigned d0_proj);
    return sat(longint'(par.phi0) - ((longint'(par.rinv) * longint'(radius)) >>> 12)
               - ((d0 * longint'(d0_proj)) >>> 16), ParW);
  endfunction

  function automatic longint proj_z(helix_t par, int unsigned radius);
    return sat(longint'(par.z0) + ((longint'(par.tanl) * longint'(radius)) >>> 9), ParW);
  endfunction

  function automatic longint magnitude(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // grant loop of the specification, with the pointer and credit carried between events
  class grant_model;
    int unsigned num_regions;
    int unsigned num_types;
    int unsigned max_grants;
    int unsigned ptr[];
    int unsigned credit[];

    function new(int unsigned regions, int unsigned types, int unsigned limit);
      num_regions = regions;
      num_types = types;
      max_grants = limit;
      ptr = new[regions];
      credit = new[regions];
      foreach (ptr[r]) begin
        ptr[r] = 0;
        credit[r] = 0;
      end
    endfunction

    // Fills the granted requesters, their pass numbers and grant numbers in grant order, the
    // eligible seeds and the match truncation of every requester. Region r owns the grants
    // j * num_regions + r, and a grant that its region does not need stays unused.
    function void run(input int unsigned count[], input int unsigned weight[],
                      input int unsigned quota[], ref int unsigned req[$], ref int unsigned pass[$],
                      ref int unsigned slot[$], ref int unsigned eligible[],
                      ref int unsigned trunc[]);
      int unsigned num_req;
      int unsigned region_grants;
      int unsigned need[];
      int unsigned done_passes[];
      int unsigned granted[][$];

      num_req = num_regions * num_types;
      region_grants = max_grants / num_regions;
      need = new[num_req];
      done_passes = new[num_req];
      eligible = new[num_req];
      trunc = new[num_req];
      granted = new[num_regions];
      req.delete();
      pass.delete();
      slot.delete();
      for (int q = 0; q < num_req; q++) begin
        eligible[q] = count[q];
        if (quota[q] < eligible[q]) begin
          eligible[q] = quota[q];
        end
        if (SeedsPerEngine < eligible[q]) begin
          eligible[q] = SeedsPerEngine;
        end
        need[q] = (eligible[q] + SeedsPerPass - 1) / SeedsPerPass;
        done_passes[q] = 0;
      end

      for (int r = 0; r < num_regions; r++) begin
        int unsigned pending;
        pending = 0;
        for (int s = 0; s < num_types; s++) begin
          pending += need[r*num_types+s];
        end
        if (credit[r] > weight[ptr[r]]) begin
          credit[r] = weight[ptr[r]];
        end
        while (granted[r].size() < region_grants && pending > 0) begin
          int unsigned q;
          q = r * num_types + ptr[r];
          if (need[q] == 0) begin
            credit[r] = 0;
            ptr[r] = (ptr[r] + 1) % num_types;
            continue;
          end
          if (credit[r] == 0) begin
            credit[r] = weight[ptr[r]];
          end
          granted[r].push_back(q);
          need[q]--;
          pending--;
          credit[r]--;
          if (credit[r] == 0 || need[q] == 0) begin
            credit[r] = 0;
            ptr[r] = (ptr[r] + 1) % num_types;
          end
        end
      end

      for (int j = 0; j < region_grants; j++) begin
        for (int r = 0; r < num_regions; r++) begin
          int unsigned q;
          if (j >= granted[r].size()) continue;
          q = granted[r][j];
          req.push_back(q);
          pass.push_back(done_passes[q]);
          slot.push_back(j * num_regions + r);
          done_passes[q]++;
        end
      end

      for (int q = 0; q < num_req; q++) begin
        int unsigned granted_seeds;
        granted_seeds = done_passes[q] * SeedsPerPass;
        if (granted_seeds > eligible[q]) begin
          granted_seeds = eligible[q];
        end
        trunc[q] = count[q] - granted_seeds;
      end
    endfunction
  endclass

  // stored contents of the eight memories of a region
  typedef struct {
    stub_t entry[MemsPerRegion][MemDepth];
    int unsigned count[MemsPerRegion];
  } region_mems_t;

  function automatic int unsigned seed_mem(int unsigned stype, bit outer);
    seed_layers_t layers;
    layers = SeedLayers[stype];
    return 32'(mem_of_layer(outer ? layers.outer : layers.inner, layers.half == HalfPlus));
  endfunction

  // corner cases met by the reference, so a test can show that it reached them
  function automatic int unsigned third_mem(int unsigned stype);
    return 32'(mem_of_layer(SeedLayers[stype].third, 1'b0));
  endfunction

  typedef struct {
    int unsigned ties;
    int unsigned phi_edge_hits;
    int unsigned z_edge_hits;
    int unsigned min_layers_met;
    int unsigned min_layers_missed;
    int unsigned saturated_hits;
    int unsigned empty_layers;
    int unsigned l1_inside;
    int unsigned l1_outside;
    int unsigned l1_edges;
  } ref_stats_t;

  // the region spans quarter phi units 0 to 65535
  localparam longint RegionPhiEnd = 65536;

  // the candidate of one granted seed, valid clear when it misses min_layers
  // d0, its slopes and the third stub address count for the triplet types of the displaced build
  function automatic cand_t expect_cand(int unsigned region, int unsigned stype, int unsigned index,
                                        seed_t seed, const_bank_t cfg, const ref region_mems_t mems,
                                        ref ref_stats_t stats, input longint d0 = 0,
                                        input logic [NumLayers-1:0][D0ProjW-1:0] d0_proj = '0,
                                        input int unsigned third_addr = 0);
    cand_t cand;
    seed_layers_t layers;
    int unsigned matched;
    ref_stats_t seen;

    cand = '0;
    layers = SeedLayers[stype];
    matched = 0;
    seen = '{default: 0};
    for (int l = 0; l < NumLayers; l++) begin
      longint phi_p;
      longint z_p;
      int unsigned mem;
      int best;
      longint best_dphi;

      if (!layers.proj[l]) begin
        continue;
      end
      phi_p = proj_phi5(seed.par, 32'(cfg.radius[l]), d0, 32'(d0_proj[l]));
      z_p = proj_z(seed.par, 32'(cfg.radius[l]));
      if (l == 0) begin
        seen.l1_inside += 32'(phi_p >= 0 && phi_p < RegionPhiEnd);
        seen.l1_outside += 32'(phi_p < 0 || phi_p >= RegionPhiEnd);
        seen.l1_edges += 32'(phi_p == -1 || phi_p == 0 || phi_p == RegionPhiEnd - 1
                             || phi_p == RegionPhiEnd);
      end
      mem = 32'(mem_of_layer(LayerW'(l), z_p >= 0));
      best = -1;
      best_dphi = 0;
      if (mems.count[mem] == 0) begin
        seen.empty_layers++;
      end
      for (int a = 0; a < mems.count[mem]; a++) begin
        longint dphi;
        longint dz;
        dphi = magnitude(longint'(mems.entry[mem][a].phi) * 4 - phi_p);
        dz   = magnitude(longint'(mems.entry[mem][a].z) * 8 - z_p);
        if (dphi <= longint'(cfg.win_phi[stype][l]) && dz <= longint'(cfg.win_z[stype][l])) begin
          if (dphi == longint'(cfg.win_phi[stype][l])) begin
            seen.phi_edge_hits++;
          end
          if (dz == longint'(cfg.win_z[stype][l])) begin
            seen.z_edge_hits++;
          end
          if (best >= 0 && dphi == best_dphi) begin
            seen.ties++;
          end
          if (best < 0 || dphi < best_dphi) begin
            best = a;
            best_dphi = dphi;
          end
        end
      end
      if (best >= 0) begin
        matched++;
        cand.hit[l]  = 1'b1;
        cand.stub[l] = mems.entry[mem][best];
        if (magnitude(
                phi_p
            ) >= (longint'(1) <<< (ParW - 1)) - 1 || magnitude(
                z_p
            ) >= (longint'(1) <<< (ParW - 1)) - 1) begin
          seen.saturated_hits++;
        end
      end
    end

    cand.valid = matched >= cfg.min_layers;
    seen.min_layers_met = (matched == cfg.min_layers);
    seen.min_layers_missed = (matched + 1 == cfg.min_layers);
    stats.ties += seen.ties;
    stats.phi_edge_hits += seen.phi_edge_hits;
    stats.z_edge_hits += seen.z_edge_hits;
    stats.min_layers_met += seen.min_layers_met;
    stats.min_layers_missed += seen.min_layers_missed;
    stats.saturated_hits += seen.saturated_hits;
    stats.empty_layers += seen.empty_layers;
    stats.l1_inside += seen.l1_inside;
    stats.l1_outside += seen.l1_outside;
    stats.l1_edges += seen.l1_edges;
    cand.cid.region = RegionW'(region);
    cand.cid.stype = TypeW'(stype);
    cand.cid.index = SeedIdxW'(index);
    cand.par = seed.par;
    cand.hit[layers.inner] = 1'b1;
    cand.hit[layers.outer] = 1'b1;
    cand.stub[layers.inner] = mems.entry[seed_mem(stype, 1'b0)][seed.inner_addr];
    cand.stub[layers.outer] = mems.entry[seed_mem(stype, 1'b1)][seed.outer_addr];
    if (layers.triplet) begin
      cand.hit[layers.third]  = 1'b1;
      cand.stub[layers.third] = mems.entry[third_mem(stype)][third_addr];
    end
    return cand;
  endfunction

  function automatic string cand_text(cand_t cand);
    string text;
    text = $sformatf(
        "valid %0d cid %0d/%0d/%0d rinv %0d phi0 %0d tanl %0d z0 %0d hit %b",
        cand.valid,
        cand.cid.region,
        cand.cid.stype,
        cand.cid.index,
        int'(cand.par.rinv),
        int'(cand.par.phi0),
        int'(cand.par.tanl),
        int'(cand.par.z0),
        cand.hit
    );
    for (int l = 0; l < NumLayers; l++) begin
      text = {
        text,
        $sformatf(
            " L%0d(phi %0d z %0d origin %h)",
            l + 1,
            int'(cand.stub[l].phi),
            int'(cand.stub[l].z),
            cand.stub[l].origin
        )
      };
    end
    return text;
  endfunction

  // the memories of one region into the model's slot record, with the bank as the active bank
  function automatic void model_region(gct_model model, slot_out out, const_bank_t cfg,
                                       int unsigned region, region_mems_t mems);
    model.set_const(1'b0, cfg);
    model.active = 1'b0;
    for (int m = 0; m < MemsPerRegion; m++) begin
      out.mem[region*MemsPerRegion+m].delete();
      for (int a = 0; a < mems.count[m]; a++) begin
        out.mem[region*MemsPerRegion+m].push_back(mems.entry[m][a]);
      end
    end
  endfunction

  // the candidate of one seed by the model, valid clear when it misses min_layers
  function automatic cand_t model_cand(gct_model model, slot_out out, int unsigned region,
                                       int unsigned stype, int unsigned index, seed_t seed);
    cand_t cand;
    void'(model.match_seed(region, stype, index, seed, out, cand));
    return cand;
  endfunction

endpackage
