package seed_tb_pkg;

  import gct_pkg::*;
  import gct_const_pkg::*;
  import gct_model_pkg::*;

  localparam longint ParMax = (longint'(1) <<< (ParW - 1)) - 1;
  localparam longint ParMin = -(longint'(1) <<< (ParW - 1));
  localparam int RegionPhi = 16384;

  typedef struct {
    int    count;
    stub_t entry[MemDepth];
  } page_t;

  // seeding constants of one seed type
  typedef struct {
    int pair_dphi;
    int pair_dz;
    int gap_base;
    int gap_recip[GapEntries];
    int rinv_max;
    int z0_max;
  } type_consts_t;

  typedef struct {
    int    pairs;
    int    issued;
    int    passed;
    int    seeds;
    seed_t seed[SeedsPerEngine];
    int    issue[SeedsPerEngine];
    int    pair_trunc;
    int    sbuf_trunc;
    bit    [7:0] saturated;
    int    replays;
    int    full_visits;
  } engine_result_t;

  // visit groups: primary inner copies with the primary outer copies, upper-band inner copies
  // with the primary and upper-band outer copies, primary inner copies with the upper-band outer
  // copies
  typedef enum int {
    GROUP_PRIMARY,
    GROUP_UPPER,
    GROUP_REPLAY
  } group_e;

  typedef struct {
    int     inner;
    group_e group;
  } visit_t;

  function automatic longint sat_par(longint value);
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

  function automatic bit compatible(stub_t inner, stub_t outer, type_consts_t cfg);
    return magnitude(phi_of(outer) - phi_of(inner)) <= longint'(cfg.pair_dphi) &&
        magnitude(z_of(outer) - z_of(inner)) <= longint'(cfg.pair_dz);
  endfunction

  function automatic int gap_index(stub_t inner, stub_t outer, type_consts_t cfg);
    longint offset;
    offset = r_of(outer) - r_of(inner) - longint'(cfg.gap_base);
    if (offset < 0) begin
      return 0;
    end
    if (offset > GapEntries - 1) begin
      return GapEntries - 1;
    end
    return int'(offset);
  endfunction

  // tracklet arithmetic of an issued pair
  function automatic helix_t tracklet(stub_t inner, stub_t outer, type_consts_t cfg);
    longint inv;
    longint rinv;
    longint tanl;
    longint phi0;
    longint z0;
    helix_t par;

    inv = longint'(cfg.gap_recip[gap_index(inner, outer, cfg)]);
    rinv = sat_par((-((phi_of(outer) - phi_of(inner)) * inv)) >>> 10);
    tanl = sat_par(((z_of(outer) - z_of(inner)) * inv) >>> 12);
    phi0 = sat_par((phi_of(inner) * 4) + ((rinv * r_of(inner)) >>> 12));
    z0 = sat_par((z_of(inner) * 8) - ((tanl * r_of(inner)) >>> 9));

    par.rinv = ParW'(rinv);
    par.phi0 = ParW'(phi0);
    par.tanl = ParW'(tanl);
    par.z0 = ParW'(z0);
    return par;
  endfunction

  // saturation seen in a helix, bits {z0, phi0, tanl, rinv} x {max, min}
  function automatic bit [7:0] saturation(helix_t par);
    longint       value [4];
    bit     [7:0] flags;
    value[0] = longint'($signed(par.rinv));
    value[1] = longint'($signed(par.tanl));
    value[2] = longint'($signed(par.phi0));
    value[3] = longint'($signed(par.z0));
    flags = '0;
    for (int k = 0; k < 4; k++) begin
      flags[2*k]   = value[k] == ParMin;
      flags[2*k+1] = value[k] == ParMax;
    end
    return flags;
  endfunction

  function automatic bit passes(helix_t par, type_consts_t cfg);
    return magnitude(longint'($signed(par.rinv))) <= longint'(cfg.rinv_max) &&
        magnitude(longint'($signed(par.z0))) <= longint'(cfg.z0_max);
  endfunction

  function automatic bit group_takes(group_e group, stub_t outer);
    case (group)
      GROUP_PRIMARY: return outer.primary;
      GROUP_REPLAY:  return upper_copy(outer);
      default:       return outer.primary || upper_copy(outer);
    endcase
  endfunction

  // visits in order, the third group holding the primary inner copies that are compatible with
  // an upper-band outer copy, and no visit of a lower-band copy
  function automatic void visit_order(page_t inner, page_t outer, type_consts_t cfg,
                                      output visit_t visits[$]);
    visits = {};
    for (int i = 0; i < inner.count; i++) begin
      if (inner.entry[i].primary) begin
        visits.push_back(visit_t'{inner: i, group: GROUP_PRIMARY});
      end
    end
    for (int i = 0; i < inner.count; i++) begin
      if (upper_copy(inner.entry[i])) begin
        visits.push_back(visit_t'{inner: i, group: GROUP_UPPER});
      end
    end
    for (int i = 0; i < inner.count; i++) begin
      bit found;
      found = 1'b0;
      for (int j = 0; j < outer.count; j++) begin
        found |= upper_copy(outer.entry[j]) && compatible(inner.entry[i], outer.entry[j], cfg);
      end
      if (inner.entry[i].primary && found) begin
        visits.push_back(visit_t'{inner: i, group: GROUP_REPLAY});
      end
    end
  endfunction

  // one engine and one event, in closed form
  // The queue of the engine holds 32 visits. A visit whose mask is pushed in the cycle of visit
  // v stays until its last pair is issued, so the visits u < v with t_last(u) >= v are still
  // there when visit v pushes, and the push of visit v finds the queue full when 32 of them are.
  function automatic engine_result_t run_engine(page_t inner, page_t outer, type_consts_t cfg);
    engine_result_t result;
    int             issue_time;
    visit_t         visits     [$];
    int             last_issue [$];
    bit             first;

    result.pairs      = 0;
    result.issued     = 0;
    result.passed     = 0;
    result.seeds      = 0;
    result.sbuf_trunc = 0;
    result.saturated  = '0;
    for (int k = 0; k < SeedsPerEngine; k++) begin
      result.seed[k] = '0;
    end
    result.replays    = 0;
    result.full_visits = 0;
    for (int k = 0; k < SeedsPerEngine; k++) begin
      result.issue[k] = 0;
    end
    first = 1'b1;
    issue_time = 0;
    visit_order(inner, outer, cfg, visits);

    foreach (visits[position]) begin
      int i;
      int queued;
      int pairs_before;
      i = visits[position].inner;
      result.replays += (visits[position].group == GROUP_REPLAY) ? 1 : 0;
      queued = 0;
      foreach (last_issue[u]) begin
        queued += (last_issue[u] >= position) ? 1 : 0;
      end
      pairs_before = result.pairs;
      for (int j = 0; j < outer.count; j++) begin
        if (group_takes(
                visits[position].group, outer.entry[j]
            ) && compatible(
                inner.entry[i], outer.entry[j], cfg
            )) begin
          result.pairs++;
          issue_time = first ? position + 1
              : ((position + 1 > issue_time + 1) ? position + 1 : issue_time + 1);
          first = 1'b0;
          if (issue_time <= PairLastIssue) begin
            helix_t par;
            result.issued++;
            par = tracklet(inner.entry[i], outer.entry[j], cfg);
            result.saturated |= saturation(par);
            if (passes(par, cfg)) begin
              result.passed++;
              if (result.seeds < SeedsPerEngine) begin
                result.seed[result.seeds].par        = par;
                result.seed[result.seeds].inner_addr = AddrW'(i);
                result.seed[result.seeds].outer_addr = AddrW'(j);
                result.issue[result.seeds]           = issue_time;
                result.seeds++;
              end else begin
                result.sbuf_trunc++;
              end
            end
          end
        end
      end
      if (result.pairs > pairs_before && position < PairLastIssue) begin
        if (queued >= MemDepth) begin
          result.full_visits++;
        end else begin
          last_issue.push_back(issue_time);
        end
      end
    end
    result.pair_trunc = result.pairs - result.issued;
    return result;
  endfunction

  // The router stores a secondary copy below 0 or from 16384 up, and at most four copies of
  // each band in a memory, so any other secondary copy of a random page is made primary.
  function automatic page_t legal_page(page_t page);
    int lower;
    int upper;
    lower = 0;
    upper = 0;
    for (int a = 0; a < page.count; a++) begin
      if (lower_copy(page.entry[a]) && lower < int'(BandLimit)) begin
        lower++;
      end else if (upper_copy(page.entry[a]) && upper < int'(BandLimit)) begin
        upper++;
      end else begin
        page.entry[a].primary = 1'b1;
      end
    end
    return page;
  endfunction

  // the page with its primary copies only, or without its lower band, and the new address of
  // every address, -1 for a copy left out
  function automatic page_t kept_copies(page_t page, bit upper, output int moved[MemDepth]);
    page_t kept;
    kept.count = 0;
    for (int a = 0; a < MemDepth; a++) begin
      kept.entry[a] = page.entry[a];
      moved[a] = -1;
    end
    for (int a = 0; a < page.count; a++) begin
      if (page.entry[a].primary || (upper && upper_copy(page.entry[a]))) begin
        kept.entry[kept.count] = page.entry[a];
        moved[a] = kept.count;
        kept.count++;
      end
    end
    return kept;
  endfunction

  // stimulus helpers
  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(32'(high - low), 0));
  endfunction

  function automatic logic [255:0] noise();
    logic [255:0] bits;
    for (int k = 0; k < 8; k++) begin
      bits[k*32+:32] = $urandom();
    end
    return bits;
  endfunction

  // a primary copy, the other fields random
  function automatic stub_t make_stub(longint phi, longint z, longint r);
    stub_t stub;
    stub         = noise();
    stub.phi     = PhiStoredW'(phi);
    stub.z       = ZW'(z);
    stub.r       = RadiusW'(r);
    stub.primary = 1'b1;
    return stub;
  endfunction

  // a primary or secondary copy at random, of the band that its phi gives
  function automatic stub_t any_stub(longint phi, longint z, longint r);
    stub_t stub;
    stub         = make_stub(phi, z, r);
    stub.primary = 1'($urandom());
    return stub;
  endfunction

  function automatic type_consts_t random_consts();
    type_consts_t value;
    value.pair_dphi = int'($urandom_range((1 << WindowW) - 1, 0));
    value.pair_dz   = int'($urandom_range((1 << WindowW) - 1, 0));
    value.gap_base  = int'($urandom_range((1 << GapBaseW) - 1, 0));
    value.rinv_max  = int'($urandom_range((1 << CutW) - 1, 0));
    value.z0_max    = int'($urandom_range((1 << CutW) - 1, 0));
    for (int i = 0; i < GapEntries; i++) begin
      value.gap_recip[i] = int'($urandom_range((1 << RecipW) - 1, 0));
    end
    return value;
  endfunction

  // seeding fields of a bank from per-type constants, the rest from the base bank
  function automatic const_bank_t to_bank(type_consts_t consts[NumSeedTypesMax], const_bank_t base);
    const_bank_t bank;
    bank = base;
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      bank.pair_dphi[s] = WindowW'(consts[s].pair_dphi);
      bank.pair_dz[s]   = WindowW'(consts[s].pair_dz);
      bank.gap_base[s]  = GapBaseW'(consts[s].gap_base);
      bank.rinv_max[s]  = CutW'(consts[s].rinv_max);
      bank.z0_max[s]    = CutW'(consts[s].z0_max);
      for (int i = 0; i < GapEntries; i++) begin
        bank.gap_recip[s][i] = RecipW'(consts[s].gap_recip[i]);
      end
    end
    return bank;
  endfunction

  // memory index of a seed type's inner or outer layer within its region
  function automatic int memory_of(int stype, bit outer);
    seed_layers_t layers;
    layers = SeedLayers[stype];
    return int'(mem_of_layer(outer ? layers.outer : layers.inner, layers.half == HalfPlus));
  endfunction

  // seeding constants of one type from a bank
  function automatic type_consts_t consts_of(const_bank_t bank, int stype);
    type_consts_t value;
    value.pair_dphi = int'(bank.pair_dphi[stype]);
    value.pair_dz   = int'(bank.pair_dz[stype]);
    value.gap_base  = int'(bank.gap_base[stype]);
    value.rinv_max  = int'(bank.rinv_max[stype]);
    value.z0_max    = int'(bank.z0_max[stype]);
    for (int i = 0; i < GapEntries; i++) begin
      value.gap_recip[i] = int'(bank.gap_recip[stype][i]);
    end
    return value;
  endfunction

  // one engine and one event by the reference model, with the bank as its active bank and
  // the slot record reused between calls
  function automatic engine_result_t model_engine(gct_model model, slot_out out, const_bank_t bank,
                                                  int region, int stype, page_t inner,
                                                  page_t outer);
    engine_result_t result;
    int unsigned    inner_mem;
    int unsigned    outer_mem;

    model.set_const(1'b0, bank);
    model.active = 1'b0;
    inner_mem = model.seed_mem(region, stype, 1'b0);
    outer_mem = model.seed_mem(region, stype, 1'b1);
    out.mem[inner_mem].delete();
    out.mem[outer_mem].delete();
    out.seeds[region][stype].delete();
    out.pair_trunc[region][stype] = 0;
    out.sbuf_trunc[region][stype] = 0;
    for (int a = 0; a < inner.count; a++) begin
      out.mem[inner_mem].push_back(inner.entry[a]);
    end
    for (int a = 0; a < outer.count; a++) begin
      out.mem[outer_mem].push_back(outer.entry[a]);
    end
    model.seed_engine(region, stype, out);

    result.pairs = 0;
    result.issued = 0;
    result.passed = 0;
    result.saturated = '0;
    result.seeds = out.seeds[region][stype].size();
    for (int k = 0; k < SeedsPerEngine; k++) begin
      result.seed[k] = (k < result.seeds) ? out.seeds[region][stype][k] : '0;
    end
    result.pair_trunc = int'(out.pair_trunc[region][stype]);
    result.sbuf_trunc = int'(out.sbuf_trunc[region][stype]);
    return result;
  endfunction

  // the model's result against the bench's own, the seeds, their number and both truncations
  function automatic string model_difference(engine_result_t model, engine_result_t bench);
    if (model.seeds != bench.seeds) begin
      return $sformatf("%0d seeds by the model, %0d by the bench", model.seeds, bench.seeds);
    end
    if (model.pair_trunc != bench.pair_trunc || model.sbuf_trunc != bench.sbuf_trunc) begin
      return $sformatf(
          "truncation %0d/%0d by the model, %0d/%0d by the bench",
          model.pair_trunc,
          model.sbuf_trunc,
          bench.pair_trunc,
          bench.sbuf_trunc
      );
    end
    for (int k = 0; k < model.seeds; k++) begin
      if (model.seed[k] != bench.seed[k]) begin
        return
            $sformatf("seed %0d %h by the model, %h by the bench", k, model.seed[k], bench.seed[k]);
      end
    end
    return "";
  endfunction

  // stored stub of a helix at radius r, phi in quarter units and z in 1/64 mm as in the seeds
  function automatic stub_t track_stub(longint rinv, longint phi0, longint tanl, longint z0,
                                       longint r);
    return make_stub((phi0 - ((rinv * r) >>> 12)) >>> 2, (z0 + ((tanl * r) >>> 9)) >>> 3, r);
  endfunction

  // the bank a testbench loads for an event, seeding fields of the built types only
  function automatic const_bank_t load_bank(type_consts_t consts[NumSeedTypesMax], int types);
    type_consts_t kept[NumSeedTypesMax];
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      kept[s] = (s < types) ? consts[s] : consts_of(DefaultConsts, s);
    end
    return to_bank(kept, DefaultConsts);
  endfunction

  // table writes that turn bank a into bank b
  function automatic int count_writes(const_bank_t a, const_bank_t b);
    int writes;
    writes = 0;
    for (int s = 0; s < NumSeedTypesMax; s++) begin
      writes += int'(a.pair_dphi[s] != b.pair_dphi[s]) + int'(a.pair_dz[s] != b.pair_dz[s])
          + int'(a.gap_base[s] != b.gap_base[s]) + int'(a.rinv_max[s] != b.rinv_max[s])
          + int'(a.z0_max[s] != b.z0_max[s]);
      for (int i = 0; i < GapEntries; i++) begin
        writes += int'(a.gap_recip[s][i] != b.gap_recip[s][i]);
      end
    end
    return writes;
  endfunction

endpackage
