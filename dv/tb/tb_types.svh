  // boundary flood, grant counters and arbiter fairness

  localparam int unsigned ChainCycle = 34;
  localparam int unsigned ChainLink = 8;
  localparam int unsigned FloodFactor = 4;
  localparam int unsigned FloodPhi = 6000;
  localparam int unsigned FloodSpacing = 40;
  localparam int unsigned SaturatedLines = 5;
  localparam int unsigned SaturatedPhi = 8000;
  localparam int unsigned SaturatedSpacing = 40;
  localparam int unsigned QuotaAboveSaturation = 31;
  localparam real FairTolerance = 0.05;

  // every seed type matched and fitted, whatever the default quotas, with weights that pass the
  // constants check
  function automatic const_bank_t all_types_bank();
    type_values_t weights;
    type_values_t quotas;
    const_bank_t bank;
    weights = by_build('{2, 2, 2, 2, 2, 2, 1, 1}, '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1});
    quotas = by_build('{2, 2, 2, 2, 1, 1, 1, 1}, '{2, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1});
    bank = build_defaults();
    for (int unsigned stype = 0; stype < NumSeedTypesMax; stype++) begin
      bank.weight[stype] = stype < TbNumTypes ? WeightW'(weights[stype]) : WeightW'(1);
      for (int unsigned region = 0; region < NumRegions; region++) begin
        bank.match_quota[region][stype] = stype < TbNumTypes ? MatchQuotaW'(8) : '0;
        bank.fit_quota[region][stype] = stype < TbNumTypes ? FitQuotaW'(quotas[stype]) : '0;
      end
    end
    return bank;
  endfunction

  // bank 1 loaded and made active before the run bit is set
  task automatic types_setup(const_bank_t bank);
    corner_setup();
    corner_load_bank(1'b1, bank);
    corner_swap_idle();
  endtask

  // boundary flood

  // a chain that leaves region A into region B (B = A + side) between L1 and L2, every stub in the
  // edge band, the L1 stub off the line by offset phi units, z on the minus side
  function automatic void flood_chain(tb_event event_item, int unsigned region, int side,
                                      int unsigned depth, real slope, int offset, real z_slope);
    longint boundary;
    boundary = side > 0 ? longint'(region + 1) * RegionSpan : longint'(region) * RegionSpan;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      longint phi;
      int z;
      real lever;
      lever = real'(DefaultConsts.radius[layer]) - real'(DefaultConsts.radius[0]);
      phi = boundary - side * longint'(depth) + side * longint'($rtoi($floor(slope * lever + 0.5)));
      if (layer == 0) phi += offset;
      phi = (phi + NumRegions * RegionSpan) % (NumRegions * RegionSpan);
      if (phi % RegionSpan >= DefaultConsts.edge_band &&
          phi % RegionSpan < RegionSpan - DefaultConsts.edge_band)
        fail($sformatf("boundary chain stub of layer %0d outside the edge band", layer));
      if (layer == 0 && phi / RegionSpan != region)
        fail("boundary chain L1 stub outside its home region");
      z = -$rtoi($floor(z_slope * real'(DefaultConsts.radius[layer]) + 0.5));
      if (!event_item.add_stub(ChainLink + layer, ChainCycle, gen.stub_word(
              layer, int'(DefaultConsts.radius[layer]), phi, z)))
        fail("boundary chain stub placed twice");
    end
  endfunction

  // every memory of region B takes four times its budget at z = 0 away from its edges, the L1
  // stubs before the chain, so B's copy of the chain's L1 stub is refused, and the L2 to L6 stubs
  // after it, so B keeps its copies of the others
  function automatic void flood_region(tb_event event_item, int unsigned region);
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      for (int unsigned index = 0; index < FloodFactor * MemDepth; index++) begin
        int unsigned link;
        int unsigned at_cycle;
        link = (layer == 0 ? 0 : PortLimit * (layer - 1)) + index % PortLimit;
        at_cycle = index / PortLimit + (layer == 0 ? 0 : ChainCycle + 1);
        if (!event_item.add_stub(link, at_cycle, gen.stub_word(
                layer,
                int'(DefaultConsts.radius[layer]),
                longint'(region) * RegionSpan + FloodPhi + FloodSpacing * index,
                0
            )))
          fail("flood stub placed twice");
      end
    end
  endfunction

  function automatic void flood_chain_stubs(output origin_t stubs[$]);
    stubs = {};
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      stubs.push_back(edge_origin(ChainLink + layer, ChainCycle));
    end
  endfunction

  // tracks of the model's result that hold two or more stubs of the chain
  function automatic int unsigned flood_sends(gct_model_pkg::slot_out out);
    origin_t chain[$];
    int unsigned count;
    flood_chain_stubs(chain);
    count = 0;
    foreach (out.sent[index]) begin
      origin_t stubs[$];
      edge_track_stubs(out.sent[index], stubs);
      if (edge_shared(stubs, chain) >= 2) count++;
    end
    return count;
  endfunction

  // the candidate of the chain, known by the origin of its lowest hit layer
  function automatic bit flood_cand(gct_model_pkg::slot_out out, int unsigned region,
                                    logic [NumLayers-1:0] hit, int unsigned stype);
    foreach (out.cands[region][index]) begin
      cand_t cand;
      int unsigned lowest;
      cand = out.cands[region][index];
      if (cand.hit != hit || cand.cid.stype != stype) continue;
      lowest = 0;
      while (!hit[lowest]) lowest++;
      if (cand.stub[lowest].origin.link == ChainLink + lowest &&
          cand.stub[lowest].origin.cycle == ChainCycle)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // The stimulus holds when the model sends the chain in both runs and the flood refuses B's copy
  // of its L1 stub, so that B matches the chain from type 2 on L2 to L6 only with the flood.
  function automatic bit flood_pair(const_bank_t bank, int unsigned region, int side,
                                    output tb_event quiet, output tb_event flooded);
    int unsigned other;
    other = (region + NumRegions + side) % NumRegions;
    for (int attempt = 0; attempt < 50; attempt++) begin
      int unsigned depth;
      real slope;
      int offset;
      real z_slope;
      gct_model_pkg::slot_out quiet_out;
      gct_model_pkg::slot_out flooded_out;

      depth = urange(30, 80);
      slope = (real'(depth) + 30.0) / 250.0 + real'(urange(0, 1000)) / 1000.0 * 0.1;
      offset = srange(2, 5) * (urange(0, 1) == 0 ? -1 : 1);
      z_slope = 0.3 + real'(urange(0, 1000)) / 1000.0 * 0.8;
      quiet = new(random_tag());
      flood_chain(quiet, region, side, depth, slope, offset, z_slope);
      flooded = new(random_tag());
      flood_region(flooded, other);
      flood_chain(flooded, region, side, depth, slope, offset, z_slope);

      quiet_out = preview_event(quiet, bank);
      flooded_out = preview_event(flooded, bank);
      if (flood_sends(quiet_out) == 0 || flood_sends(flooded_out) == 0) continue;
      if (!flood_cand(flooded_out, other, 6'b111110, 2) || flood_cand(quiet_out, other, 6'b111110, 2))
        continue;
      for (int unsigned mem = 0; mem < MemsPerRegion; mem++) begin
        if (flooded_out.budget_trunc[other*MemsPerRegion+mem] < (FloodFactor - 1) * MemDepth)
          fail($sformatf("boundary flood leaves memory %0d of region %0d under four times its budget",
                         mem, other));
      end
      $display("boundary flood: region %0d into %0d, %0d guests of region %0d flooded", region,
               other, flooded_out.guests[other], other);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic test_flood_boundary();
    int unsigned regions[4] = '{2, NumRegions - 1, 5, 0};
    int sides[4] = '{1, 1, -1, -1};
    const_bank_t bank;
    tb_event events[$];
    origin_t chain[$];
    string problems[$];
    int unsigned first;

    bank = all_types_bank();
    types_setup(bank);
    start_run();
    foreach (regions[index]) begin
      tb_event quiet;
      tb_event flooded;
      if (!flood_pair(bank, regions[index], sides[index], quiet, flooded))
        fail($sformatf("no boundary chain of region %0d meets the flood case", regions[index]));
      events.push_back(quiet);
      events.push_back(flooded);
    end
    first = sb.state.history.size();
    send_all(events);
    corner_wait_outputs(events.size());

    // The chain is sent once in both runs. The words of every region but B that hold no two of
    // its stubs are the same with and without the flood of B.
    flood_chain_stubs(chain);
    foreach (regions[index]) begin
      int unsigned other;
      other = (regions[index] + NumRegions + sides[index]) % NumRegions;
      for (int unsigned run = 0; run < 2; run++) begin
        logic [TrackW-1:0] holding[$];
        string name;
        name = $sformatf("boundary flood of region %0d, %s", other, run == 0 ? "alone" : "flooded");
        band_once(name, corner_tracks[2*index+run], sb.state.history[first+2*index+run], chain,
                  problems, holding);
      end
      for (int unsigned region = 0; region < NumRegions; region++) begin
        logic [TrackW-1:0] quiet_words[$];
        logic [TrackW-1:0] flooded_words[$];
        if (region == other) continue;
        band_region_rest(corner_tracks[2*index], sb.state.history[first+2*index], region, chain,
                         quiet_words);
        band_region_rest(corner_tracks[2*index+1], sb.state.history[first+2*index+1], region, chain,
                         flooded_words);
        if (flooded_words != quiet_words)
          problems.push_back($sformatf(
              "boundary flood of region %0d: region %0d sends %0d other words alone and %0d flooded",
              other, region, quiet_words.size(), flooded_words.size()));
      end
    end
    foreach (problems[index]) $display("%s", problems[index]);
    if (problems.size() > 0) fail(problems[0]);
  endtask

  // saturation

  // five lines of constant azimuth at z = 0 in every region and layer, so every engine sees 25
  // pairs that pass its cuts and fills its seed buffer, one copy per memory and cycle
  function automatic tb_event saturated_event();
    tb_event event_item;
    event_item = new(random_tag());
    for (int unsigned line = 0; line < SaturatedLines; line++) begin
      for (int unsigned region = 0; region < NumRegions; region++) begin
        for (int unsigned layer = 0; layer < NumLayers; layer++) begin
          int unsigned position;
          position = (line * NumRegions + region) * NumLayers + layer;
          if (!event_item.add_stub(position % NumLinks, position / NumLinks, gen.stub_word(
                  layer,
                  int'(DefaultConsts.radius[layer]),
                  longint'(region) * RegionSpan + SaturatedPhi + SaturatedSpacing * line,
                  0
              )))
            fail("saturating stub placed twice");
        end
      end
    end
    return event_item;
  endfunction

  function automatic const_bank_t saturated_bank(int unsigned weights[TbNumTypes]);
    const_bank_t bank;
    bank = build_defaults();
    for (int unsigned stype = 0; stype < TbNumTypes; stype++) begin
      bank.weight[stype] = WeightW'(weights[stype]);
      for (int unsigned region = 0; region < NumRegions; region++)
        bank.match_quota[region][stype] = MatchQuotaW'(QuotaAboveSaturation);
    end
    return bank;
  endfunction

  task automatic check_saturated(const_bank_t bank);
    gct_model_pkg::slot_out out;
    out = preview_event(saturated_event(), bank);
    for (int unsigned region = 0; region < NumRegions; region++) begin
      for (int unsigned stype = 0; stype < TbNumTypes; stype++) begin
        if (out.seeds[region][stype].size() != SeedsPerEngine)
          fail($sformatf("saturating event gives %0d seeds to region %0d type %0d",
                         out.seeds[region][stype].size(), region, stype));
      end
    end
    if (out.grants.size() != MatchPasses)
      fail($sformatf("saturating event gives %0d grants", out.grants.size()));
  endtask

  // grant counters over apb and the model's grants since the last clear
  task automatic read_grants(output longint unsigned grants[TbNumTypes]);
    logic [ApbDataW-1:0] value;
    for (int unsigned stype = 0; stype < TbNumTypes; stype++) begin
      reg_read(CntGrantBase + 4 * stype, value);
      grants[stype] = value;
      if (value !== 32'(sb.expected_counter(CntGrantBase + 4 * stype)))
        fail($sformatf("grant counter of type %0d reads %0d, the model gives %0d", stype, value,
                       sb.expected_counter(CntGrantBase + 4 * stype)));
    end
  endtask

  // weights as one digit per seed type, from +WEIGHTS
  function automatic void fair_weights(string text, output int unsigned weights[TbNumTypes]);
    if (text.len() != TbNumTypes) fail($sformatf("+WEIGHTS=%s needs one digit per seed type", text));
    for (int unsigned stype = 0; stype < TbNumTypes; stype++) begin
      byte digit;
      digit = text.getc(stype);
      if (digit < "1" || digit > "9") fail($sformatf("+WEIGHTS=%s needs one digit per seed type", text));
      weights[stype] = digit - "0";
    end
  endfunction

  // saturated events on one weight set, then one row of shares against the weights
  task automatic fair_run(int unsigned weights[TbNumTypes], int unsigned count, bit check_share);
    const_bank_t bank;
    tb_event events[$];
    longint unsigned grants[TbNumTypes];
    longint unsigned total;
    int unsigned weight_sum;
    real worst;
    string row;
    string name;
    bit missed;

    bank = saturated_bank(weights);
    if (const_check(bank) != 0)
      fail($sformatf("weight set %p fails the constants check with code %0d", weights,
                     const_check(bank)));
    check_saturated(bank);
    corner_setup();
    corner_load_bank(1'b1, bank);
    corner_swap_idle();
    start_run();
    repeat (count) events.push_back(saturated_event());
    send_all(events);
    drain();
    read_grants(grants);

    total = 0;
    weight_sum = 0;
    foreach (grants[stype]) begin
      total += grants[stype];
      weight_sum += weights[stype];
    end
    if (total != longint'(count) * MatchPasses)
      fail($sformatf("%0d grants in %0d saturated events, expected %0d", total, count,
                     count * MatchPasses));

    worst = 0.0;
    missed = 1'b0;
    row = "";
    foreach (grants[stype]) begin
      real share;
      real target;
      real error;
      share = real'(grants[stype]) / real'(total);
      target = real'(weights[stype]) / real'(weight_sum);
      error = (share - target) / target;
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
      if (error > FairTolerance) missed = 1'b1;
      row = {row, $sformatf(" %6.4f/%6.4f", share, target)};
    end
    name = "";
    foreach (weights[stype]) name = {name, $sformatf("%0d", weights[stype])};
    $display("fairness %s %0d events:%s worst %0.2f %% %s", name, count, row, 100.0 * worst,
             missed ? "FAIL" : "pass");
    if (check_share && missed)
      fail($sformatf("a grant share misses its weight share by %0.2f %%, over the 5 %% limit",
                     100.0 * worst));
  endtask

  task automatic test_fairness();
    int unsigned weights[TbNumTypes];
    int unsigned count;
    string text;
    if (!$value$plusargs("WEIGHTS=%s", text))
      text = TbBuild == BUILD_DISPLACED ? "32111111111" : "43211111";
    if (!$value$plusargs("EVENTS=%d", count)) count = 1000;
    fair_weights(text, weights);
    watchdog = longint'(count + 40) * SlotCycles * 4 + DefaultWatchdog;
    fair_run(weights, count, 1'b1);
  endtask

  // a few saturated events, the counters equal to the model's grants and the shares to the weights
  task automatic test_fairness_quick();
    fair_run(by_build('{4, 3, 2, 1, 1, 1, 1, 1}, '{3, 2, 1, 1, 1, 1, 1, 1, 1, 1, 1}), 3, 1'b1);
  endtask

  // grant counters from reset, accumulating over events and banks, and cleared

  task automatic test_grant_counters();
    type_values_t unequal;
    longint unsigned grants[TbNumTypes];
    tb_event events[$];
    logic shadow;
    unequal = by_build('{4, 4, 1, 1, 1, 1, 1, 1}, '{3, 2, 1, 1, 1, 1, 1, 1, 1, 1, 1});
    apply_reset();

    for (int unsigned stype = 0; stype < TbNumTypes; stype++) begin
      reg_check(CntGrantBase + 4 * stype, '0, "grant counter after reset");
      reg_write(CntGrantBase + 4 * stype, 32'h1, 1'b1);
    end
    read_grants(grants);

    // tracks, then saturated events on the default constants
    start_run();
    repeat (3) events.push_back(track_event(urange(4, 12), urange(10, 40)));
    events.push_back(saturated_event());
    events.push_back(saturated_event());
    send_all(events);
    drain();
    read_grants(grants);
    if (grants.sum() < 2 * MatchPasses) fail("saturated events grant fewer than 112 passes each");

    // cleared, then saturated events on unequal weights after a swap while running
    reg_write(RegCounterClear, 32'h1);
    for (int unsigned stype = 0; stype < TbNumTypes; stype++)
      reg_check(CntGrantBase + 4 * stype, '0, "grant counter after a clear");
    shadow = !sb.state.active;
    do @(posedge clk_i); while (sb.bank_in_use(shadow));
    for (int unsigned stype = 0; stype < TbNumTypes; stype++) begin
      reg_write(bank_address(shadow, 'h40 + 4 * stype), unequal[stype]);
      for (int unsigned region = 0; region < NumRegions; region++)
        reg_write(bank_address(shadow, 'hC00 + 64 * region + 4 * stype), QuotaAboveSaturation);
    end
    reg_write(RegSwap, 32'h1);
    do @(posedge clk_i); while (sb.state.pending);
    if (sb.state.active != shadow) fail("swap to the unequal weights refused");
    events.delete();
    repeat (3) events.push_back(saturated_event());
    send_all(events);
    drain();

    // with a region's 14 grants in one round of the weights, each requester gets its weight in
    // every event
    read_grants(grants);
    foreach (grants[stype]) begin
      if (grants[stype] != 3 * NumRegions * unequal[stype])
        fail($sformatf("type %0d has %0d grants in three saturated events, the weights give %0d",
                       stype, grants[stype], 3 * NumRegions * unequal[stype]));
    end
  endtask

  // match quotas for every seed type, a flood of region A away from its edge bands

  localparam int unsigned QuotaBaseLinks = 8;
  localparam int unsigned QuotaBaseCycles = 70;
  localparam int unsigned QuotaFloodStubs = 1024;
  localparam int unsigned QuotaEvents = 6;

  function automatic const_bank_t quota_bank();
    const_bank_t bank;
    bank = build_defaults();
    for (int unsigned region = 0; region < NumRegions; region++) begin
      for (int unsigned stype = 0; stype < NumSeedTypesMax; stype++) begin
        if (stype >= 4 && stype < NumSeedTypes) bank.match_quota[region][stype] = MatchQuotaW'(8);
        bank.fit_quota[region][stype] =
            stype < 4 ? FitQuotaW'(2) : stype < NumSeedTypes ? FitQuotaW'(1) : '0;
      end
    end
    return bank;
  endfunction

  // the words of an event in random order
  function automatic void quota_shuffle(ref stub_word_t words[$]);
    for (int index = words.size() - 1; index > 0; index--) begin
      int unsigned other;
      stub_word_t word;
      other = urange(0, index);
      word = words[index];
      words[index] = words[other];
      words[other] = word;
    end
  endfunction

  // random tracks of seed types 0 to 7 and pile-up, 70 stubs on each of links 0 to 7
  function automatic tb_event quota_base_event();
    tb_event scratch;
    tb_event event_item;
    stub_word_t words[$];
    int unsigned tracks;
    scratch = new();
    tracks = urange(20, 70);
    repeat (tracks) void'(gen.add_track(scratch, urange(0, NumSeedTypes - 1)));
    foreach (scratch.stubs[index]) words.push_back(scratch.stubs[index].word);
    while (words.size() < QuotaBaseLinks * QuotaBaseCycles) words.push_back(gen.noise_word());
    quota_shuffle(words);
    event_item = new(random_tag());
    foreach (words[index]) begin
      if (!event_item.add_stub(index % QuotaBaseLinks, index / QuotaBaseLinks, words[index]))
        fail("quota flood stub placed twice");
    end
    return event_item;
  endfunction

  // the base event with 1,024 stubs of chains inside region A on links 8 to 23, 16 a cycle
  function automatic tb_event quota_flooded_event(tb_event base, int unsigned region);
    tb_event scratch;
    tb_event event_item;
    stub_word_t words[$];
    scratch = new();
    while (scratch.stubs.size() < QuotaFloodStubs) begin
      if (!gen.add_track(scratch, urange(0, NumSeedTypes - 1), region))
        fail("no flood chain could be placed");
    end
    foreach (scratch.stubs[index]) words.push_back(scratch.stubs[index].word);
    quota_shuffle(words);
    event_item = new(base.tag);
    foreach (base.stubs[index]) begin
      void'(event_item.add_stub(base.stubs[index].link, base.stubs[index].cycle,
                                base.stubs[index].word));
    end
    for (int unsigned index = 0; index < QuotaFloodStubs; index++) begin
      int unsigned local_phi;
      local_phi = words[index].phi[PhiLocalW-1:0];
      if (words[index].phi[PhiW-1:PhiLocalW] != region || local_phi < DefaultConsts.edge_band ||
          local_phi >= RegionSpan - DefaultConsts.edge_band)
        fail("flood stub outside region A or inside an edge band");
      if (!event_item.add_stub(QuotaBaseLinks + index % (NumLinks - QuotaBaseLinks),
                               index / (NumLinks - QuotaBaseLinks), words[index]))
        fail("flood stub placed twice");
    end
    return event_item;
  endfunction

  // passes that a region asks for, each seed type up to its match quota
  function automatic int unsigned quota_need(gct_model_pkg::slot_out out, const_bank_t bank,
                                             int unsigned region);
    int unsigned need;
    need = 0;
    for (int unsigned stype = 0; stype < TbNumTypes; stype++) begin
      int unsigned eligible;
      eligible = out.seeds[region][stype].size();
      if (eligible > bank.match_quota[region][stype]) eligible = bank.match_quota[region][stype];
      if (eligible > SeedsPerEngine) eligible = SeedsPerEngine;
      need += (eligible + SeedsPerPass - 1) / SeedsPerPass;
    end
    return need;
  endfunction

  // events from reset, their words at the port, checked against the model as usual
  task automatic quota_run(const_bank_t bank, tb_event events[$],
                           output tb_rules_pkg::tb_port_event seen[$]);
    types_setup(bank);
    start_run();
    send_all(events);
    corner_wait_outputs(events.size());
    seen = corner_tracks;
    drain();
    check_counters();
    check_status();
  endtask

  // track words of the regions other than A
  function automatic void quota_others(tb_rules_pkg::tb_port_event seen, int unsigned region,
                                       output logic [TrackW-1:0] words[$]);
    words = {};
    for (int unsigned word = 1; word < seen.words.size(); word++) begin
      track_word_t track;
      track = seen.words[word];
      if (track.cid.region != region) words.push_back(seen.words[word]);
    end
  endfunction

  // Each region A runs six events from reset, alone and then with A flooded. An event is taken
  // when its flooded form asks for more than the 112 passes in all and A for more than its own
  // share, so that a grant limit shared by all regions would cut other regions. The arbiter state
  // carried between the events lets such a cut move the grants of later events too.
  task automatic test_quota_flood();
    int unsigned regions[3] = '{2, 5, NumRegions - 1};
    const_bank_t bank;
    gct_model_pkg::gct_model model;

    bank = quota_bank();
    model = new(TbBuild);
    if (const_check(bank) != 0)
      fail($sformatf("the bench's constants check refuses the quota bank with code %0d",
                     const_check(bank)));
    if (model.check_constants(bank) != 0)
      fail($sformatf("the model's constants check refuses the quota bank with code %0d",
                     model.check_constants(bank)));

    foreach (regions[index]) begin
      int unsigned region;
      int unsigned changed;
      tb_event events[2][$];
      tb_rules_pkg::tb_port_event seen[2][$];

      region = regions[index];
      for (int unsigned item = 0; item < QuotaEvents; item++) begin
        tb_event base;
        tb_event flooded;
        int unsigned total;
        bit found;
        found = 1'b0;
        for (int attempt = 0; attempt < 40 && !found; attempt++) begin
          gct_model_pkg::slot_out out;
          base = quota_base_event();
          flooded = quota_flooded_event(base, region);
          out = preview_event(flooded, bank);
          total = 0;
          for (int unsigned other = 0; other < NumRegions; other++)
            total += quota_need(out, bank, other);
          found = total > MatchPasses && quota_need(out, bank, region) > MatchPasses / NumRegions;
        end
        if (!found)
          fail($sformatf("no event with a flood of region %0d asks for more than %0d passes",
                         region, MatchPasses));
        $display("quota flood of region %0d, event %0d: %0d passes asked for in all", region, item,
                 total);
        events[0].push_back(base);
        events[1].push_back(flooded);
      end

      quota_run(bank, events[0], seen[0]);
      quota_run(bank, events[1], seen[1]);

      // no track word of another region changes, every difference printed before the test fails
      changed = 0;
      for (int unsigned item = 0; item < QuotaEvents; item++) begin
        logic [TrackW-1:0] alone[$];
        logic [TrackW-1:0] flooded[$];
        quota_others(seen[0][item], region, alone);
        quota_others(seen[1][item], region, flooded);
        if (alone.size() == 0)
          fail($sformatf("quota flood of region %0d, event %0d: no other region sends a track",
                         region, item));
        if (flooded.size() != alone.size()) begin
          $display("quota flood of region %0d, event %0d: other regions send %0d tracks alone, %0d flooded",
                   region, item, alone.size(), flooded.size());
          changed++;
          continue;
        end
        foreach (alone[word]) begin
          if (flooded[word] !== alone[word]) begin
            $display("quota flood of region %0d, event %0d: track %0d of another region is %032h alone, %032h flooded",
                     region, item, word, alone[word], flooded[word]);
            changed++;
          end
        end
      end
      if (changed != 0)
        fail($sformatf("quota flood of region %0d changes %0d track words of other regions", region,
                       changed));
    end
  endtask
