  // boundary tracks sent once, and the edge band flood

  localparam int unsigned EdgeLinkTruncated = 10;
  localparam int unsigned EdgeChainLink = 8;
  localparam int unsigned EdgeChainCycle = 20;
  localparam int unsigned EdgeBaseLinks = 8;
  localparam int unsigned EdgeBaseStubs = 70;
  localparam int unsigned EdgeBaseTracks = 14;
  localparam int unsigned EdgeFloodCycles = 64;
  localparam int unsigned EdgeFloodEvents = 12;

  class edge_chain;
    origin_t stubs[$];
    int unsigned region;
    int unsigned other;
  endclass

  function automatic origin_t edge_origin(int unsigned link, int unsigned at_cycle);
    origin_t origin;
    origin.link = LinkW'(link);
    origin.cycle = CycleW'(at_cycle);
    return origin;
  endfunction

  function automatic longint edge_phi(int unsigned region, longint local_phi);
    return (longint'(region) * RegionSpan + local_phi + NumRegions * RegionSpan) %
        (NumRegions * RegionSpan);
  endfunction

  function automatic int unsigned edge_shared(origin_t first[$], origin_t second[$]);
    int unsigned count;
    count = 0;
    foreach (first[index]) foreach (second[other]) if (first[index] == second[other]) count++;
    return count;
  endfunction

  function automatic void edge_cand_stubs(cand_t cand, output origin_t stubs[$]);
    stubs = {};
    for (int unsigned layer = 0; layer < NumLayers; layer++)
      if (cand.hit[layer]) stubs.push_back(cand.stub[layer].origin);
  endfunction

  function automatic void edge_track_stubs(fitted_t track, output origin_t stubs[$]);
    stubs = {};
    for (int unsigned layer = 0; layer < NumLayers; layer++)
      if (track.hit[layer]) stubs.push_back(track.origin[layer]);
  endfunction

  // tracks of the model's result that hold three or more stubs of the chain
  function automatic int unsigned edge_sends(gct_model_pkg::slot_out out, edge_chain chain);
    int unsigned count;
    count = 0;
    foreach (out.sent[index]) begin
      origin_t stubs[$];
      edge_track_stubs(out.sent[index], stubs);
      if (edge_shared(stubs, chain.stubs) >= 3) count++;
    end
    return count;
  endfunction

  // a candidate of the other region without an L1 hit that holds a primary copy, so admission
  // keeps it, and two or more stubs of the chain
  function automatic bit edge_home_copy(gct_model_pkg::slot_out out, edge_chain chain);
    foreach (out.cands[chain.other][index]) begin
      cand_t cand;
      origin_t stubs[$];
      bit primary;
      cand = out.cands[chain.other][index];
      if (cand.hit[0]) continue;
      primary = 1'b0;
      for (int unsigned layer = 0; layer < NumLayers; layer++)
        if (cand.hit[layer] && cand.stub[layer].primary) primary = 1'b1;
      if (!primary) continue;
      edge_cand_stubs(cand, stubs);
      if (edge_shared(stubs, chain.stubs) >= 2) return 1'b1;
    end
    return 1'b0;
  endfunction

  // input of the interface specification's boundary case, a pile-up L2 stub of region 0 next to
  // the track's, from region 7 into region 0
  function automatic edge_chain edge_pileup_event(const_bank_t bank, output tb_event event_item);
    longint local_phi[NumLayers] = '{16265, 16470, 16707, 17002, 17297, 17658};
    int z[NumLayers] = '{-2043, -2976, -4058, -5402, -6749, -8395};
    int unsigned links[NumLayers] = '{9, 13, 17, 6, 18, 22};
    int unsigned cycles[NumLayers] = '{1, 2, 1, 6, 0, 1};
    edge_chain chain;
    chain = new();
    chain.region = NumRegions - 1;
    chain.other = 0;
    event_item = new(random_tag());
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      void'(event_item.add_stub(links[layer], cycles[layer], gen.stub_word(
          layer, int'(bank.radius[layer]), edge_phi(NumRegions - 1, local_phi[layer]), z[layer])));
      chain.stubs.push_back(edge_origin(links[layer], cycles[layer]));
    end
    void'(event_item.add_stub(14, 2, gen.stub_word(1, int'(bank.radius[1]), edge_phi(0, 75), -2925)));
    return chain;
  endfunction

  // a track from region A into A + 1 between L1 and L2, its L1 stub on link 10 behind four L1
  // stubs of A + 1 in the same half on links 0 to 3 in the same cycle
  function automatic edge_chain edge_truncated_event(const_bank_t bank, int unsigned region,
                                                     output tb_event event_item);
    int unsigned other;
    int unsigned band;
    other = (region + 1) % NumRegions;
    band = bank.edge_band;
    for (int attempt = 0; attempt < 200; attempt++) begin
      edge_chain chain;
      gct_model_pkg::slot_out out;
      int depth;
      real slope_low;
      real slope_high;
      real slope;
      int at_cycle;
      int sign;
      int z_inner;
      bit placed;

      depth = srange(24, 240);
      slope_low = real'(depth + 16) / (real'(bank.radius[1]) - real'(bank.radius[0]));
      slope_high = real'(int'(band) + depth - 24) / (real'(bank.radius[3]) - real'(bank.radius[0]));
      if (slope_high > 2.5) slope_high = 2.5;
      if (slope_high <= slope_low) continue;
      slope = slope_low + real'(urange(0, 1000)) / 1000.0 * (slope_high - slope_low);
      at_cycle = srange(2, 60);
      sign = urange(0, 1) == 0 ? -1 : 1;
      z_inner = sign * srange(int'(bank.z_band) + 40, 1500);

      chain = new();
      chain.region = region;
      chain.other = other;
      event_item = new(random_tag());
      placed = 1'b1;
      for (int unsigned link = 0; link < PortLimit; link++) begin
        placed &= event_item.add_stub(link, at_cycle, gen.stub_word(
            0, int'(bank.radius[0]), edge_phi(other, srange(int'(band), RegionSpan - int'(band) - 1)),
            sign * srange(int'(bank.z_band) + 40, 3000)));
      end
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        real lever;
        longint local_phi;
        int z;
        lever = real'(bank.radius[layer]) - real'(bank.radius[0]);
        local_phi = RegionSpan - depth + longint'($rtoi($floor(slope * lever + 0.5)));
        z = $rtoi($floor(real'(z_inner) * real'(bank.radius[layer]) / real'(bank.radius[0]) + 0.5));
        placed &= event_item.add_stub(EdgeLinkTruncated + layer, at_cycle, gen.stub_word(
            layer, int'(bank.radius[layer]), edge_phi(region, local_phi), z));
        chain.stubs.push_back(edge_origin(EdgeLinkTruncated + layer, at_cycle));
      end
      if (!placed) fail("truncated chain stub placed twice");

      out = preview_event(event_item, bank);
      if (edge_sends(out, chain) == 0) continue;
      return chain;
    end
    fail($sformatf("no chain of region %0d is sent by the model", region));
    return null;
  endfunction

  // a track from region A into A + 1 between L2 and L3, its L1 stub deeper in A than the edge band,
  // z near the z band at L2 and strip z spread, so that some neighbour candidate misses the copy
  // of the L2 stub and starts on a home stub
  function automatic edge_chain edge_deep_event(const_bank_t bank, int unsigned region,
                                                output tb_event event_item);
    int unsigned other;
    int unsigned band;
    other = (region + 1) % NumRegions;
    band = bank.edge_band;
    for (int attempt = 0; attempt < 2000; attempt++) begin
      edge_chain chain;
      gct_model_pkg::slot_out out;
      real slope;
      int depth;
      int z_outer;
      real z_slope;
      longint local_phi[NumLayers];
      bit placed;

      slope = 1.5 + real'(urange(0, 1000)) / 1000.0 * 1.3;
      depth = srange(100, int'(band) - 40);
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        real lever;
        lever = real'(bank.radius[layer]) - real'(bank.radius[1]);
        local_phi[layer] = RegionSpan - depth + longint'($rtoi($floor(slope * lever + 0.5)));
      end
      if (local_phi[0] >= RegionSpan - band - 8) continue;
      if (local_phi[2] < RegionSpan + 8 || local_phi[3] >= RegionSpan + band - 8) continue;
      z_outer = (urange(0, 1) == 0 ? -1 : 1) * srange(int'(bank.z_band) + 1, int'(bank.z_band) + 80);
      z_slope = real'(srange(-400, 400)) / 1000.0;

      chain = new();
      chain.region = region;
      chain.other = other;
      event_item = new(random_tag());
      placed = 1'b1;
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        int z;
        z = z_outer + $rtoi($floor(z_slope * (real'(bank.radius[layer]) - real'(bank.radius[1])) + 0.5));
        if (layer >= 3) z += srange(-100, 100);
        placed &= event_item.add_stub(EdgeChainLink + layer, EdgeChainCycle, gen.stub_word(
            layer, int'(bank.radius[layer]), edge_phi(region, local_phi[layer]), z));
        chain.stubs.push_back(edge_origin(EdgeChainLink + layer, EdgeChainCycle));
      end
      if (!placed) fail("deep chain stub placed twice");

      out = preview_event(event_item, bank);
      if (edge_sends(out, chain) == 0 || !edge_home_copy(out, chain)) continue;
      return chain;
    end
    return null;
  endfunction

  // the first breach in the words of one event of the rule that a track is sent once, each word's
  // stubs taken from the model's candidate of the same canonical id, and with exact set, of the
  // rule that exactly one word holds three stubs of the chain
  function automatic string edge_once_error(string name, int unsigned index,
                                            gct_model_pkg::slot_out out, edge_chain chain,
                                            bit exact = 1'b0);
    tb_rules_pkg::tb_port_event seen;
    origin_t stubs[MaxTracks][$];
    cid_t cids[MaxTracks];
    int unsigned tracks;
    int unsigned holding;

    seen = corner_tracks[index];
    tracks = seen.words.size() - 1;
    holding = 0;
    for (int unsigned word = 0; word < tracks; word++) begin
      track_word_t track;
      bit found;
      track = seen.words[word+1];
      cids[word] = track.cid;
      found = 1'b0;
      foreach (out.cands[track.cid.region][position]) begin
        if (out.cands[track.cid.region][position].cid != track.cid) continue;
        edge_cand_stubs(out.cands[track.cid.region][position], stubs[word]);
        found = 1'b1;
      end
      if (!found)
        return $sformatf("%s event %0d: track %0d has id %03h, which the model never matched", name,
                         index, word, track.cid);
      if (edge_shared(stubs[word], chain.stubs) >= 3) holding++;
    end

    for (int unsigned word = 0; word < tracks; word++) begin
      for (int unsigned other = word + 1; other < tracks; other++) begin
        int unsigned shared;
        shared = edge_shared(stubs[word], stubs[other]);
        if (shared >= 2)
          return $sformatf("%s event %0d: tracks %03h and %03h share %0d stubs", name, index,
                           cids[word], cids[other], shared);
      end
    end
    if (holding == 0)
      return $sformatf("%s event %0d: no track holds three stubs of the chain", name, index);
    if (exact && holding > 1)
      return $sformatf("%s event %0d: %0d tracks hold three stubs of the chain", name, index,
                       holding);
    return "";
  endfunction

  function automatic void edge_check_once(string name, int unsigned index,
                                          gct_model_pkg::slot_out out, edge_chain chain);
    string error;
    error = edge_once_error(name, index, out, chain);
    if (error != "") fail(error);
  endfunction

  // sends the events and checks each against the rule, the model comparing every word meanwhile
  task automatic edge_run(string name, tb_event events[$], edge_chain chains[$]);
    int unsigned first;
    int unsigned home_copies;
    first = sb.state.history.size();
    send_all(events);
    corner_wait_outputs(events.size());
    home_copies = 0;
    foreach (events[index]) begin
      gct_model_pkg::slot_out out;
      out = sb.state.history[first+index];
      home_copies += edge_home_copy(out, chains[index]);
      edge_check_once(name, index, out, chains[index]);
    end
    $display("%s: %0d events, each track sent once, %0d with an admitted candidate of the other region",
             name, events.size(), home_copies);
  endtask

  task automatic test_boundary_pileup();
    tb_event events[$];
    edge_chain chains[$];
    tb_event event_item;
    corner_setup();
    start_run();
    chains.push_back(edge_pileup_event(build_defaults(), event_item));
    events.push_back(event_item);
    edge_run("boundary pile-up", events, chains);
  endtask

  task automatic test_boundary_port_truncation();
    tb_event events[$];
    edge_chain chains[$];
    corner_setup();
    start_run();
    repeat (12) begin
      tb_event event_item;
      chains.push_back(edge_truncated_event(build_defaults(), urange(0, NumRegions - 1),
                                            event_item));
      events.push_back(event_item);
    end
    edge_run("boundary port truncation", events, chains);
  endtask

  task automatic test_boundary_outside_band();
    tb_event events[$];
    edge_chain chains[$];
    const_bank_t bank;
    bank = all_types_bank();
    types_setup(bank);
    start_run();
    repeat (4) begin
      tb_event event_item;
      edge_chain chain;
      chain = edge_deep_event(bank, urange(0, NumRegions - 1), event_item);
      if (chain == null) fail("no chain with its L1 stub outside the edge band meets the case");
      chains.push_back(chain);
      events.push_back(event_item);
    end
    edge_run("boundary outside the band", events, chains);
  endtask

  // a track with d0 near -3.5 mm from region 0 into region 7 between L1 and L2, its L1 stub 4 phi
  // units inside region 0. The type 2 pair of region 7 assumes d0 = 0, so its projection into L1
  // falls about 60 phi units short of the edge and misses the L1 copy.
  function automatic edge_chain edge_displaced_pair_event(const_bank_t bank,
                                                          output tb_event event_item);
    longint local_phi[5] = '{16388, 16240, 16140, 16049, 15972};
    int z[5] = '{-2742, -3822, -5070, -6600, -8200};
    int unsigned links[5] = '{0, 22, 21, 22, 23};
    int unsigned cycles[5] = '{54, 4, 68, 19, 29};
    edge_chain chain;
    chain = new();
    chain.region = 0;
    chain.other = NumRegions - 1;
    event_item = new(random_tag());
    for (int unsigned layer = 0; layer < 5; layer++) begin
      void'(event_item.add_stub(links[layer], cycles[layer], gen.stub_word(
          layer, int'(bank.radius[layer]), edge_phi(NumRegions - 1, local_phi[layer]), z[layer])));
      chain.stubs.push_back(edge_origin(links[layer], cycles[layer]));
    end
    return chain;
  endfunction

  task automatic test_boundary_displaced_pair();
    tb_event events[$];
    edge_chain chains[$];
    tb_event event_item;
    if (TbBuild != BUILD_DISPLACED) fail("boundary_displaced_pair needs the displaced build");
    corner_setup();
    start_run();
    chains.push_back(edge_displaced_pair_event(build_defaults(), event_item));
    events.push_back(event_item);
    edge_run("boundary displaced pair", events, chains);
  endtask

  // flood of the upper edge band of one region

  // 14 chains and pile-up on links 0 to 7, 70 stubs on each from cycle 0
  function automatic tb_event edge_base_event();
    tb_event event_item;
    event_item = new(random_tag());
    for (int unsigned link = 0; link < NumLinks; link++) begin
      for (int unsigned at_cycle = 0; at_cycle < SlotCycles; at_cycle++) begin
        if (link >= EdgeBaseLinks || at_cycle >= EdgeBaseStubs) event_item.used[link][at_cycle] = 1'b1;
      end
    end
    repeat (EdgeBaseTracks) begin
      if (!gen.add_track(event_item, urange(0, TbNumTypes - 1))) fail("no chain could be placed");
    end
    for (int unsigned link = 0; link < EdgeBaseLinks; link++) begin
      for (int unsigned at_cycle = 0; at_cycle < EdgeBaseStubs; at_cycle++) begin
        if (!event_item.used[link][at_cycle])
          void'(event_item.add_stub(link, at_cycle, gen.noise_word()));
      end
    end
    for (int unsigned link = 0; link < NumLinks; link++) begin
      for (int unsigned at_cycle = 0; at_cycle < SlotCycles; at_cycle++) begin
        if (link >= EdgeBaseLinks || at_cycle >= EdgeBaseStubs) event_item.used[link][at_cycle] = 1'b0;
      end
    end
    if (event_item.stubs.size() != EdgeBaseLinks * EdgeBaseStubs)
      fail($sformatf("%0d stubs on links 0 to 7", event_item.stubs.size()));
    return event_item;
  endfunction

  // the same words, and two stubs per cycle for every memory of the region on the 16 links from
  // first_link, each in its upper edge band, L1 and L2 outside the z band so that each goes to one
  // half
  function automatic tb_event edge_flooded_event(const_bank_t bank, tb_event base,
                                                 int unsigned region,
                                                 int unsigned first_link = EdgeBaseLinks);
    tb_event event_item;
    int unsigned band;
    band = bank.edge_band;
    event_item = new(base.tag);
    foreach (base.stubs[index]) begin
      void'(event_item.add_stub(base.stubs[index].link, base.stubs[index].cycle,
                                base.stubs[index].word));
    end
    for (int unsigned at_cycle = 0; at_cycle < EdgeFloodCycles; at_cycle++) begin
      for (int unsigned mem = 0; mem < MemsPerRegion; mem++) begin
        for (int unsigned copy = 0; copy < 2; copy++) begin
          int unsigned layer;
          int z;
          layer = mem < 4 ? mem / 2 : mem - 2;
          if (mem < 4 && mem % 2 == 0) z = -srange(int'(bank.z_band) + 1, 3000);
          else if (mem < 4) z = srange(int'(bank.z_band), 3000);
          else z = srange(-3000, 3000);
          if (!event_item.add_stub(first_link + 2 * mem + copy, at_cycle, gen.stub_word(
                  layer, int'(bank.radius[layer]),
                  edge_phi(region, srange(RegionSpan - int'(band), RegionSpan - 1)), z)))
            fail("flood stub placed twice");
        end
      end
    end
    return event_item;
  endfunction

  function automatic void edge_region_words(tb_rules_pkg::tb_port_event seen, int unsigned region,
                                            output logic [TrackW-1:0] words[$]);
    words = {};
    for (int unsigned word = 1; word < seen.words.size(); word++) begin
      track_word_t track;
      track = seen.words[word];
      if (track.cid.region == region) words.push_back(seen.words[word]);
    end
  endfunction

  // tracks of a region in the model's result, by seed and stub origins
  function automatic void edge_show_sent(gct_model_pkg::slot_out out, int unsigned region);
    foreach (out.sent[index]) begin
      fitted_t track;
      string stubs;
      track = out.sent[index];
      if (track.cid.region != region) continue;
      stubs = "";
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        if (track.hit[layer])
          stubs = {stubs, $sformatf(" L%0d %0d/%0d", layer + 1, track.origin[layer].link,
                                    track.origin[layer].cycle)};
      end
      $display("  seed type %0d index %0d, link/cycle:%s", track.cid.stype, track.cid.index, stubs);
    end
  endfunction

  // the same events from reset twice, the second time with the flood, and every region but the
  // flooded one compared between the runs
  task automatic edge_flood_compare(int unsigned region, tb_event quiet[$], tb_event flooded[$],
                                    output int unsigned next_tracks,
                                    output int unsigned next_differs,
                                    output int unsigned others_differ);
    tb_rules_pkg::tb_port_event alone[$];
    int unsigned next;
    int unsigned quiet_first;
    int unsigned flooded_first;

    next = (region + 1) % NumRegions;
    corner_setup();
    start_run();
    quiet_first = sb.state.history.size();
    send_all(quiet);
    corner_wait_outputs(quiet.size());
    alone = corner_tracks;

    corner_setup();
    start_run();
    flooded_first = sb.state.history.size();
    send_all(flooded);
    corner_wait_outputs(flooded.size());

    next_tracks = 0;
    next_differs = 0;
    others_differ = 0;
    foreach (quiet[index]) begin
      bit other_differs;
      other_differs = 1'b0;
      for (int unsigned other = 0; other < NumRegions; other++) begin
        logic [TrackW-1:0] quiet_words[$];
        logic [TrackW-1:0] flooded_words[$];
        if (other == region) continue;
        edge_region_words(alone[index], other, quiet_words);
        edge_region_words(corner_tracks[index], other, flooded_words);
        if (other == next) next_tracks += quiet_words.size();
        if (quiet_words == flooded_words) continue;
        $display("flood of region %0d: event %0d, region %0d sends %0d tracks alone and %0d flooded",
                 region, index, other, quiet_words.size(), flooded_words.size());
        $display(" alone");
        edge_show_sent(sb.state.history[quiet_first+index], other);
        $display(" flooded");
        edge_show_sent(sb.state.history[flooded_first+index], other);
        if (other == next) next_differs++;
        else other_differs = 1'b1;
      end
      others_differ += other_differs;
    end
    $display("flood of region %0d: region %0d differs in %0d of %0d events, other regions in %0d",
             region, next, next_differs, quiet.size(), others_differ);
  endtask

  task automatic test_flood_edge_band();
    tb_event quiet[$];
    tb_event flooded[$];
    int unsigned region;
    int unsigned next_tracks;
    int unsigned next_differs;
    int unsigned others_differ;

    region = urange(0, NumRegions - 1);
    repeat (EdgeFloodEvents) quiet.push_back(edge_base_event());
    foreach (quiet[index]) flooded.push_back(edge_flooded_event(build_defaults(), quiet[index], region));
    edge_flood_compare(region, quiet, flooded, next_tracks, next_differs, others_differ);
    if (next_differs + others_differ > 0)
      fail($sformatf("flood of region %0d changes region %0d in %0d of %0d events, others in %0d",
                     region, (region + 1) % NumRegions, next_differs, quiet.size(), others_differ));
  endtask

  // flood of the upper edge band of one region, the own stubs of the next region away from its
  // lower edge band

  localparam int unsigned OwnFloodLinks = 16;
  localparam int unsigned OwnFloodCycles = 64;
  localparam int unsigned OwnTracks = 4;
  localparam int unsigned OtherTracks = 10;
  localparam int unsigned OwnMemLimit = 24;
  localparam int OwnTrackLow = RegionSpan / 2;
  localparam int OwnTrackHigh = 10400;
  localparam int OwnPileupLow = 13400;
  localparam int OwnPileupSpread = 300;

  // pile-up z of each memory, apart by more than every pair_dz of the two memories of a seed type
  localparam int OwnPileupZ[MemsPerRegion] = '{-3000, 8000, -10000, 3000, -5000, 0, 5000, -10000};

  function automatic int unsigned own_layer(int unsigned mem);
    return mem < 4 ? mem / 2 : mem - 2;
  endfunction

  // The pile-up forms no pair, and its phi is farther from the tracks than every pair window.
  // Every engine therefore has at most 16 pairs on own stubs, all issued wherever the neighbour's
  // copies sit in its memories.
  function automatic void own_check_windows(const_bank_t bank);
    for (int unsigned stype = 0; stype < TbNumTypes; stype++) begin
      int unsigned inner;
      int unsigned outer;
      int gap;
      inner = mem_of_layer(SeedLayers[stype].inner, SeedLayers[stype].half == HalfPlus);
      outer = mem_of_layer(SeedLayers[stype].outer, SeedLayers[stype].half == HalfPlus);
      gap = OwnPileupZ[inner] - OwnPileupZ[outer];
      if (gap < 0) gap = -gap;
      if (gap <= int'(bank.pair_dz[stype]) + 2 * OwnPileupSpread)
        fail($sformatf("pile-up of memories %0d and %0d pairs in seed type %0d", inner, outer,
                       stype));
      if (OwnPileupLow - OwnTrackHigh <= int'(bank.pair_dphi[stype]))
        fail($sformatf("pile-up pairs with the tracks in seed type %0d", stype));
    end
  endfunction

  // a track of seed types 0 to 3 in the region, every stub between the track bounds
  function automatic void own_track_words(int unsigned region, output stub_word_t words[$]);
    for (int attempt = 0; attempt < 5000; attempt++) begin
      tb_event scratch;
      bit kept;
      scratch = new();
      if (!gen.add_track(scratch, urange(0, 3), region, 0, 0.5)) continue;
      kept = 1'b1;
      foreach (scratch.stubs[index]) begin
        int local_phi;
        local_phi = int'(scratch.stubs[index].word.phi[PhiLocalW-1:0]);
        if (scratch.stubs[index].word.phi[PhiW-1:PhiLocalW] != region || local_phi < OwnTrackLow ||
            local_phi >= OwnTrackHigh)
          kept = 1'b0;
      end
      if (!kept) continue;
      words = {};
      foreach (scratch.stubs[index]) words.push_back(scratch.stubs[index].word);
      return;
    end
    fail($sformatf("no track of region %0d between local phi %0d and %0d", region, OwnTrackLow,
                   OwnTrackHigh));
  endfunction

  function automatic void own_place(tb_event event_item, int unsigned at_cycle, stub_word_t word);
    event_item.place_cycle = int'(at_cycle);
    if (!event_item.place(word)) fail($sformatf("no free link in cycle %0d", at_cycle));
    event_item.place_cycle = -1;
  endfunction

  // own copies of the next region at most 24 per memory and 4 per memory and cycle, none below
  // local phi 8192 nor in the upper edge band, and nothing in the lower edge band of the region
  // after it
  function automatic void own_check_load(const_bank_t bank, tb_event event_item,
                                         int unsigned region);
    int unsigned next;
    int unsigned after;
    int unsigned total[MemsPerRegion];
    int unsigned per_cycle[SlotCycles][MemsPerRegion];
    next = (region + 1) % NumRegions;
    after = (region + 2) % NumRegions;
    foreach (event_item.stubs[index]) begin
      stub_word_t word;
      int unsigned home;
      int local_phi;
      int z;
      word = event_item.stubs[index].word;
      home = int'(word.phi[PhiW-1:PhiLocalW]);
      local_phi = int'(word.phi[PhiLocalW-1:0]);
      z = int'(word.z);
      if (home == after && local_phi < int'(bank.edge_band))
        fail($sformatf("stub in the lower edge band of region %0d", after));
      if (home != next) continue;
      if (local_phi < OwnTrackLow || local_phi >= RegionSpan - int'(bank.edge_band))
        fail($sformatf("stub of region %0d at local phi %0d", next, local_phi));
      for (int unsigned mem = 0; mem < MemsPerRegion; mem++) begin
        if (own_layer(mem) != word.layer) continue;
        if (mem < 4 && mem % 2 == 0 && z >= int'(bank.z_band)) continue;
        if (mem < 4 && mem % 2 == 1 && z < -int'(bank.z_band)) continue;
        total[mem]++;
        per_cycle[event_item.stubs[index].cycle][mem]++;
      end
    end
    for (int unsigned mem = 0; mem < MemsPerRegion; mem++) begin
      if (total[mem] > OwnMemLimit)
        fail($sformatf("%0d own stubs in memory %0d of region %0d", total[mem], mem, next));
      for (int unsigned at_cycle = 0; at_cycle < SlotCycles; at_cycle++) begin
        if (per_cycle[at_cycle][mem] > PortLimit)
          fail($sformatf("%0d own stubs in memory %0d of region %0d in cycle %0d",
                         per_cycle[at_cycle][mem], mem, next, at_cycle));
      end
    end
  endfunction

  // Links 16 to 23 carry 70 stubs each. Region A + 1 has four tracks, each in a cycle of its own
  // from cycle 18 on, and pile-up in every cycle to 63, with three stubs in one memory every eighth
  // cycle. The other regions take tracks and noise.
  function automatic tb_event own_base_event(const_bank_t bank, int unsigned region);
    tb_event event_item;
    int unsigned next;
    int unsigned after;
    int unsigned band;
    next = (region + 1) % NumRegions;
    after = (region + 2) % NumRegions;
    band = bank.edge_band;
    event_item = new(random_tag());
    for (int unsigned link = 0; link < NumLinks; link++) begin
      for (int unsigned at_cycle = 0; at_cycle < SlotCycles; at_cycle++) begin
        if (link < OwnFloodLinks || at_cycle >= EdgeBaseStubs) event_item.used[link][at_cycle] = 1'b1;
      end
    end

    // tracks of A + 1
    for (int unsigned track = 0; track < OwnTracks; track++) begin
      stub_word_t words[$];
      int unsigned links[$];
      int unsigned at_cycle;
      do at_cycle = urange(18 + 12 * track, 27 + 12 * track); while (at_cycle % 8 == 1);
      own_track_words(next, words);
      for (int unsigned link = OwnFloodLinks; link < NumLinks; link++) links.push_back(link);
      links.shuffle();
      foreach (words[index]) begin
        if (!event_item.add_stub(links[index], at_cycle, words[index]))
          fail("track stub placed twice");
      end
    end

    // pile-up of A + 1
    for (int unsigned at_cycle = 0; at_cycle < OwnFloodCycles; at_cycle++) begin
      int unsigned mems[$];
      if (at_cycle % 8 == 1) mems = '{at_cycle / 8, at_cycle / 8, at_cycle / 8, (at_cycle / 8 + 4) % 8};
      else mems = '{at_cycle % 8, (at_cycle + 3) % 8};
      foreach (mems[index]) begin
        int unsigned layer;
        layer = own_layer(mems[index]);
        own_place(event_item, at_cycle, gen.stub_word(
                  layer, int'(bank.radius[layer]) + srange(-8, 8),
                  edge_phi(next, srange(OwnPileupLow, RegionSpan - int'(band) - 1)),
                  OwnPileupZ[mems[index]] + srange(-OwnPileupSpread, OwnPileupSpread)));
      end
    end

    // other regions
    repeat (OtherTracks) begin
      tb_event scratch;
      int unsigned home;
      scratch = new();
      do home = urange(0, NumRegions - 1); while (home == next);
      if (!gen.add_track(scratch, urange(0, TbNumTypes - 1), home)) fail("no chain could be placed");
      foreach (scratch.stubs[index]) begin
        if (!event_item.place(scratch.stubs[index].word)) fail("no free place for a chain stub");
      end
    end
    for (int unsigned link = OwnFloodLinks; link < NumLinks; link++) begin
      for (int unsigned at_cycle = 0; at_cycle < EdgeBaseStubs; at_cycle++) begin
        stub_word_t word;
        if (event_item.used[link][at_cycle]) continue;
        do word = gen.noise_word();
        while (word.phi[PhiW-1:PhiLocalW] == next ||
               (word.phi[PhiW-1:PhiLocalW] == after && word.phi[PhiLocalW-1:0] < band));
        void'(event_item.add_stub(link, at_cycle, word));
      end
    end

    own_check_load(bank, event_item, region);
    return event_item;
  endfunction

  // The flood of A's upper band rides on links 0 to 15, so that a ranking by link alone would put
  // its copies ahead of A + 1's own stubs of the same cycle and fill A + 1's budget by cycle 16.
  task automatic test_flood_band_own_stubs();
    const_bank_t bank;
    tb_event quiet[$];
    tb_event flooded[$];
    int unsigned region;
    int unsigned next;
    int unsigned next_tracks;
    int unsigned next_differs;
    int unsigned others_differ;

    bank = build_defaults();
    own_check_windows(bank);
    region = urange(0, NumRegions - 1);
    next = (region + 1) % NumRegions;
    repeat (EdgeFloodEvents) quiet.push_back(own_base_event(bank, region));
    foreach (quiet[index]) flooded.push_back(edge_flooded_event(bank, quiet[index], region, 0));
    edge_flood_compare(region, quiet, flooded, next_tracks, next_differs, others_differ);
    $display("flood of region %0d: region %0d sends %0d tracks in %0d events alone", region, next,
             next_tracks, quiet.size());
    if (next_differs + others_differ > 0)
      fail($sformatf("flood of region %0d changes region %0d in %0d of %0d events, others in %0d",
                     region, next, next_differs, quiet.size(), others_differ));
    if (next_tracks == 0) fail($sformatf("region %0d sends no track without the flood", next));
  endtask

  // flood of the edge band beside an interior track, and tracks across an edge whose owner holds
  // only copies of the neighbour's stubs or whose L1 stub the pair types cannot reach

  localparam int unsigned InteriorRegion = 2;
  localparam longint InteriorPairPhi[2] = '{20, 40};
  localparam longint InteriorTrackPhi = 8000;
  localparam int unsigned InteriorFloodStubs = 128;
  localparam int unsigned InteriorFloodLink = 8;
  localparam int unsigned InteriorFloodLinks = 16;
  localparam int InteriorFloodLow = 16324;
  localparam int InteriorFloodZLow = 900;
  localparam int InteriorFloodZHigh = 1100;
  localparam int InteriorPairZ = 710;
  localparam logic [CidW-1:0] InteriorCid = 11'h230;
  localparam logic [NumLayers-1:0] InteriorHits = 6'b111110;
  localparam int unsigned NoL1Events = 12;
  localparam int unsigned DisplacedL1Events = 128;
  localparam int DisplacedL1Reach = 150;
  localparam int unsigned BandMargin = 16;
  localparam real PhiPerRadian = real'(NumRegions * RegionSpan) / (2.0 * 3.141592653589793);

  function automatic void edge_show_words(logic [TrackW-1:0] words[$]);
    foreach (words[index]) begin
      track_word_t track;
      track = words[index];
      $display("  track %03h hits %06b rinv %0d phi0 %0d d0 %0d", track.cid, track.hit,
               longint'(track.rinv), longint'(track.phi0), longint'(track.d0));
    end
  endfunction

  function automatic void edge_event_words(tb_rules_pkg::tb_port_event seen,
                                           output logic [TrackW-1:0] words[$]);
    words = {};
    for (int unsigned word = 1; word < seen.words.size(); word++) words.push_back(seen.words[word]);
  endfunction

  // each event against the rule that exactly one word holds three stubs of the chain and no two
  // words share two stubs, every breach shown before the test fails
  task automatic edge_run_exact(string name, tb_event events[$], edge_chain chains[$]);
    int unsigned first;
    int unsigned failed;
    first = sb.state.history.size();
    send_all(events);
    corner_wait_outputs(events.size());
    failed = 0;
    foreach (events[index]) begin
      string error;
      logic [TrackW-1:0] words[$];
      error = edge_once_error(name, index, sb.state.history[first+index], chains[index], 1'b1);
      if (error == "") continue;
      $display("%s", error);
      edge_event_words(corner_tracks[index], words);
      edge_show_words(words);
      failed++;
    end
    if (failed > 0)
      fail($sformatf("%s: %0d of %0d events break the rule that a track is sent once", name,
                     failed, events.size()));
    $display("%s: %0d events, each track sent once", name, events.size());
  endtask

  // the trailer one cycle after the last stub, where frame_of puts the trailer of a link without
  // stubs after cycle 0
  function automatic void interior_trailers(tb_event event_item);
    for (int unsigned link = 0; link < NumLinks; link++) begin
      int unsigned last;
      last = 0;
      foreach (event_item.stubs[index]) begin
        if (event_item.stubs[index].link == link && event_item.stubs[index].cycle > last)
          last = event_item.stubs[index].cycle;
      end
      event_item.trailer_delay[link] = last >= 1 ? 1 : 0;
    end
  endfunction

  // two L2 stubs in the lower edge band of region 2 and a radial track at local phi 8000, z = r
  function automatic tb_event interior_event(const_bank_t bank);
    tb_event event_item;
    event_item = new(random_tag());
    foreach (InteriorPairPhi[index]) begin
      void'(event_item.add_stub(index, 0, gen.stub_word(
          1, int'(bank.radius[1]), edge_phi(InteriorRegion, InteriorPairPhi[index]),
          InteriorPairZ)));
    end
    for (int unsigned layer = 1; layer < NumLayers; layer++) begin
      void'(event_item.add_stub(2 + layer, 2, gen.stub_word(
          layer, int'(bank.radius[layer]), edge_phi(InteriorRegion, InteriorTrackPhi),
          int'(bank.radius[layer]))));
    end
    interior_trailers(event_item);
    return event_item;
  endfunction

  // the same words and 128 L3 stubs in the upper edge band of region 1, 16 per cycle from cycle 0
  function automatic tb_event interior_flooded_event(const_bank_t bank, tb_event base);
    tb_event event_item;
    event_item = new(base.tag);
    foreach (base.stubs[index]) begin
      void'(event_item.add_stub(base.stubs[index].link, base.stubs[index].cycle,
                                base.stubs[index].word));
    end
    for (int unsigned stub = 0; stub < InteriorFloodStubs; stub++) begin
      if (!event_item.add_stub(InteriorFloodLink + stub % InteriorFloodLinks,
                               stub / InteriorFloodLinks, gen.stub_word(
              2, int'(bank.radius[2]),
              edge_phi(InteriorRegion - 1, srange(InteriorFloodLow, RegionSpan - 1)),
              srange(InteriorFloodZLow, InteriorFloodZHigh))))
        fail("flood stub placed twice");
    end
    interior_trailers(event_item);
    return event_item;
  endfunction

  task automatic interior_run(tb_event event_item, output logic [TrackW-1:0] words[$],
                              output gct_model_pkg::slot_out out);
    tb_event events[$];
    int unsigned first;
    corner_setup();
    trk_sink.set_mode(SINK_HIGH);
    ro_sink.set_mode(SINK_HIGH);
    start_run();
    first = sb.state.history.size();
    events.push_back(event_item);
    send_all(events);
    corner_wait_outputs(1);
    edge_region_words(corner_tracks[0], InteriorRegion, words);
    out = sb.state.history[first];
  endtask

  task automatic test_flood_band_interior();
    const_bank_t bank;
    tb_event quiet;
    tb_event flooded;
    logic [TrackW-1:0] quiet_words[$];
    logic [TrackW-1:0] flooded_words[$];
    gct_model_pkg::slot_out quiet_out;
    gct_model_pkg::slot_out flooded_out;
    string problems[$];

    bank = build_defaults();
    quiet = interior_event(bank);
    flooded = interior_flooded_event(bank, quiet);
    interior_run(quiet, quiet_words, quiet_out);
    interior_run(flooded, flooded_words, flooded_out);
    $display("region %0d alone, %0d tracks", InteriorRegion, quiet_words.size());
    edge_show_words(quiet_words);
    edge_show_sent(quiet_out, InteriorRegion);
    $display("region %0d beside the flood, %0d tracks", InteriorRegion, flooded_words.size());
    edge_show_words(flooded_words);
    edge_show_sent(flooded_out, InteriorRegion);

    if (quiet_words.size() != 1) begin
      problems.push_back($sformatf("region %0d sends %0d tracks alone, expected 1", InteriorRegion,
                                   quiet_words.size()));
    end else begin
      track_word_t track;
      track = quiet_words[0];
      if (track.cid != InteriorCid || track.hit != InteriorHits || track.rinv != 0)
        problems.push_back($sformatf(
            "region %0d sends track %03h hits %06b rinv %0d alone, expected %03h hits %06b rinv 0",
            InteriorRegion, track.cid, track.hit, longint'(track.rinv), InteriorCid, InteriorHits));
    end
    if (flooded_words != quiet_words)
      problems.push_back($sformatf("region %0d sends other words beside the flood",
                                   InteriorRegion));
    foreach (problems[index]) $display("%s", problems[index]);
    if (problems.size() > 0) fail(problems[0]);
  endtask

  // azimuth in phi units at a radius in r units of a helix with curvature in 1/mm and d0 in mm,
  // to first order in d0
  function automatic real edge_helix_phi(real phi0, real curvature, real d0, int unsigned radius);
    real r_mm;
    r_mm = real'(radius) / 2.0;
    return phi0 - ($asin(curvature * r_mm / 2.0) + d0 / r_mm) * PhiPerRadian;
  endfunction

  function automatic longint edge_round(real value);
    return longint'($rtoi($floor(value + 0.5)));
  endfunction

  function automatic int edge_helix_z(real z0, real tanl, int unsigned radius);
    return int'(edge_round((z0 + tanl * real'(radius) / 2.0) * 8.0));
  endfunction

  function automatic void edge_place(tb_event event_item, edge_chain chain, stub_word_t word);
    if (!event_item.place(word)) fail("no free place for a chain stub");
    chain.stubs.push_back(edge_origin(event_item.stubs[$].link, event_item.stubs[$].cycle));
  endfunction

  // L2 to L6 in the upper edge band of region 7 and no L1 stub, the L1 projection in region 0
  function automatic edge_chain no_l1_fixed_event(const_bank_t bank, output tb_event event_item);
    longint local_phi[NumLayers-1] = '{16323, 16190, 16024, 15859, 15656};
    int z[NumLayers-1] = '{-4225, -5818, -7796, -9774, -12193};
    int unsigned links[NumLayers-1] = '{3, 4, 10, 12, 18};
    int unsigned cycles[NumLayers-1] = '{4, 4, 42, 45, 51};
    edge_chain chain;
    chain = new();
    chain.region = 0;
    chain.other = NumRegions - 1;
    event_item = new(random_tag());
    foreach (local_phi[index]) begin
      void'(event_item.add_stub(links[index], cycles[index], gen.stub_word(
          index + 1, int'(bank.radius[index+1]), edge_phi(NumRegions - 1, local_phi[index]),
          z[index])));
      chain.stubs.push_back(edge_origin(links[index], cycles[index]));
    end
    return chain;
  endfunction

  // A track across a region boundary between L1 and L2 without its L1 stub, L2 to L6 in the edge
  // band of the far region and the L1 projection at least 24 phi units inside the owner, so both
  // regions hold every stub. The model must send a track of three of its stubs.
  function automatic edge_chain no_l1_random_event(const_bank_t bank, output tb_event event_item);
    int unsigned band;
    band = bank.edge_band;
    for (int attempt = 0; attempt < 2000; attempt++) begin
      edge_chain chain;
      gct_model_pkg::slot_out out;
      int unsigned owner;
      int side;
      longint boundary;
      real curvature;
      real spread;
      real offset;
      real phi0;
      real z0;
      real tanl;
      longint phi[NumLayers];
      bit kept;

      // side 1 puts the owner above the boundary, so the track turns to lower phi
      owner = urange(0, NumRegions - 1);
      side = urange(0, 1) == 0 ? -1 : 1;
      boundary = longint'(owner + (side < 0 ? 1 : 0)) * RegionSpan;
      curvature = real'(side) * (4.0 + real'(urange(0, 9000)) / 1000.0) * 1.0e-5;
      spread = real'(side) * (edge_helix_phi(0.0, curvature, 0.0, bank.radius[0]) -
                              edge_helix_phi(0.0, curvature, 0.0, bank.radius[1]));
      offset = spread * (0.15 + real'(urange(0, 700)) / 1000.0);
      if (offset < 24.0 || spread - offset < 8.0) continue;
      phi0 = real'(boundary) + real'(side) * offset -
          edge_helix_phi(0.0, curvature, 0.0, bank.radius[0]);
      kept = 1'b1;
      for (int unsigned layer = 1; layer < NumLayers; layer++) begin
        longint depth;
        phi[layer] = edge_round(edge_helix_phi(phi0, curvature, 0.0, bank.radius[layer]));
        depth = (boundary - phi[layer]) * side;
        if (depth < 8 || depth > longint'(band - BandMargin)) kept = 1'b0;
      end
      if (!kept) continue;

      z0 = real'(srange(-400, 400)) / 8.0;
      tanl = real'(srange(-1500, 1500)) / 1000.0;
      chain = new();
      chain.region = owner;
      chain.other = side > 0 ? (owner + NumRegions - 1) % NumRegions : (owner + 1) % NumRegions;
      event_item = new(random_tag());
      for (int unsigned layer = 1; layer < NumLayers; layer++) begin
        edge_place(event_item, chain, gen.stub_word(layer, int'(bank.radius[layer]),
                                                    edge_phi(0, phi[layer]),
                                                    edge_helix_z(z0, tanl, bank.radius[layer])));
      end

      out = preview_event(event_item, bank);
      if (edge_sends(out, chain) > 0) return chain;
    end
    fail("no track without its L1 stub is sent by the model");
    return null;
  endfunction

  task automatic test_boundary_no_l1();
    const_bank_t bank;
    tb_event events[$];
    edge_chain chains[$];
    tb_event event_item;
    bank = build_defaults();
    corner_setup();
    start_run();
    chains.push_back(no_l1_fixed_event(bank, event_item));
    events.push_back(event_item);
    repeat (NoL1Events) begin
      chains.push_back(no_l1_random_event(bank, event_item));
      events.push_back(event_item);
    end
    edge_run_exact("boundary without L1", events, chains);
  endtask

  // L1 in region 7 33 phi units below the boundary, L2 to L6 in region 0, d0 near 3 mm
  function automatic edge_chain displaced_l1_fixed_event(const_bank_t bank,
                                                         output tb_event event_item);
    longint phi[NumLayers] = '{131039, 181, 385, 616, 837, 1101};
    int z[NumLayers] = '{18, 98, 192, 308, 424, 567};
    int unsigned links[NumLayers] = '{23, 19, 19, 6, 3, 12};
    int unsigned cycles[NumLayers] = '{3, 3, 4, 2, 4, 4};
    edge_chain chain;
    chain = new();
    chain.region = NumRegions - 1;
    chain.other = 0;
    event_item = new(random_tag());
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      void'(event_item.add_stub(links[layer], cycles[layer], gen.stub_word(
          layer, int'(bank.radius[layer]), phi[layer], z[layer])));
      chain.stubs.push_back(edge_origin(links[layer], cycles[layer]));
    end
    return chain;
  endfunction

  // A track with |d0| of 1 to 8 mm whose L1 stub lies within 150 phi units of a region boundary and
  // whose other stubs stay in the edge band of both regions. The model must send it at least once,
  // and sends gives the number of its tracks that hold three stubs of the chain.
  function automatic edge_chain displaced_l1_event(const_bank_t bank, output tb_event event_item,
                                                   output int unsigned sends,
                                                   output bit crossing);
    int unsigned band;
    band = bank.edge_band;
    for (int attempt = 0; attempt < 5000; attempt++) begin
      edge_chain chain;
      gct_model_pkg::slot_out out;
      longint boundary;
      longint inner;
      longint home;
      real d0;
      real curvature;
      real phi0;
      real z0;
      real tanl;
      longint phi[NumLayers];
      bit kept;

      boundary = longint'(urange(0, NumRegions - 1)) * RegionSpan;
      inner = longint'(srange(-DisplacedL1Reach, DisplacedL1Reach));
      d0 = (urange(0, 1) == 0 ? -1.0 : 1.0) * (1.0 + real'(urange(0, 7000)) / 1000.0);
      curvature = (real'(urange(0, 8000)) / 1000.0 - 4.0) * 1.0e-4;
      phi0 = real'(boundary + inner) - edge_helix_phi(0.0, curvature, d0, bank.radius[0]);
      kept = 1'b1;
      crossing = 1'b0;
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        phi[layer] = edge_round(edge_helix_phi(phi0, curvature, d0, bank.radius[layer]));
        if (phi[layer] - boundary < -longint'(band - BandMargin) ||
            phi[layer] - boundary > longint'(band - BandMargin))
          kept = 1'b0;
        if ((phi[layer] >= boundary) != (inner >= 0)) crossing = 1'b1;
      end
      if (!kept) continue;

      z0 = real'(srange(-480, 480)) / 8.0;
      tanl = real'(srange(-1200, 1200)) / 1000.0;
      home = edge_phi(0, phi[0]) / RegionSpan;
      chain = new();
      chain.region = int'(home);
      chain.other = inner >= 0 ? (int'(home) + NumRegions - 1) % NumRegions :
          (int'(home) + 1) % NumRegions;
      event_item = new(random_tag());
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        edge_place(event_item, chain, gen.stub_word(layer, int'(bank.radius[layer]),
                                                    edge_phi(0, phi[layer]),
                                                    edge_helix_z(z0, tanl, bank.radius[layer])));
      end

      out = preview_event(event_item, bank);
      sends = edge_sends(out, chain);
      if (sends > 0) return chain;
    end
    fail("no displaced track with its L1 stub near a region boundary is sent by the model");
    return null;
  endfunction

  task automatic test_boundary_displaced_l1();
    const_bank_t bank;
    tb_event events[$];
    edge_chain chains[$];
    tb_event event_item;
    int unsigned crossings;
    int unsigned twice;
    if (TbBuild != BUILD_DISPLACED) fail("boundary_displaced_l1 needs the displaced build");
    bank = build_defaults();
    corner_setup();
    start_run();
    chains.push_back(displaced_l1_fixed_event(bank, event_item));
    events.push_back(event_item);
    crossings = 0;
    twice = 0;
    repeat (DisplacedL1Events) begin
      int unsigned sends;
      bit crossing;
      chains.push_back(displaced_l1_event(bank, event_item, sends, crossing));
      events.push_back(event_item);
      crossings += crossing;
      twice += sends > 1;
    end
    $display("%0d displaced tracks, %0d across the edge, %0d sent more than once by the model",
             DisplacedL1Events, crossings, twice);
    edge_run_exact("boundary displaced L1", events, chains);
  endtask
