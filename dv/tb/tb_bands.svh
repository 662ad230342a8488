  // boundary tracks of fixed stimulus, each run from reset with one event

  localparam int unsigned BandFloodRegion = 1;
  localparam int unsigned BandFloodStubs = 128;
  localparam int unsigned BandFloodLink = 8;
  localparam int unsigned BandFloodLinks = 16;
  localparam int unsigned BandFloodStep = 7;
  localparam int unsigned BandFloodSpread = 60;
  localparam int unsigned BandFloodZStep = 13;
  localparam int BandL3FloodZ = -1100;
  localparam int unsigned BandL3FloodZSpread = 201;
  localparam int BandL1FloodZ = 200;
  localparam int unsigned BandL1FloodZSpread = 8801;

  // track without an L1 stub, L2 in region 0 and L3 to L6 in the upper edge band of region 7
  localparam longint BandTrackPhi[5] = '{39, 130978, 130812, 130647, 130444};
  localparam int BandTrackZ[5] = '{-4225, -5818, -7796, -9774, -12193};

  // the same track 100 phi units lower, all of it in region 7
  localparam longint BandLowTrackPhi[5] = '{131011, 130878, 130712, 130547, 130344};

  localparam longint BandPairPhi[3] = '{16300, 16320, 16340};
  localparam int BandPairZ = -710;

  // one L4 stub more than the write ports take in a cycle
  localparam longint BandPortPhi[5] = '{8000, 8100, 8200, 8300, 8400};
  localparam int unsigned BandPortLink = 19;
  localparam int unsigned BandPortCycle = 10;

  // six-stub tracks, L1 to L6
  localparam longint BandTripletPhi[6] = '{63122, 63843, 64601, 65505, 66396, 67483};
  localparam int BandTripletZ[6] = '{-1382, -2237, -3230, -4469, -5715, -7253};
  localparam longint BandAcrossPhi[6] = '{49303, 48910, 48454, 47885, 47316, 46617};
  localparam int BandAcrossZ[6] = '{46, -13, -80, -164, -249, -353};
  localparam longint BandDisplacedPhi[6] = '{33035, 32944, 32600, 32053, 31448, 30669};
  localparam int BandDisplacedZ[6] = '{422, 637, 887, 1199, 1511, 1895};

  function automatic void band_add(const_bank_t bank, tb_event event_item, edge_chain chain,
                                   int unsigned link, int unsigned at_cycle, int unsigned layer,
                                   longint phi, int z);
    if (!event_item.add_stub(link, at_cycle,
                             gen.stub_word(layer, int'(bank.radius[layer]), phi, z)))
      fail("band stub placed twice");
    if (chain != null) chain.stubs.push_back(edge_origin(link, at_cycle));
  endfunction

  // the track's L3 stub on link 3 in cycle 0 beside three L2 stubs of region 0 on links 0 to 2,
  // its other stubs on links 4 to 7 in cycle 2
  function automatic edge_chain band_far_event(const_bank_t bank, output tb_event event_item);
    edge_chain chain;
    int unsigned link;
    chain = new();
    event_item = new(random_tag());
    foreach (BandPairPhi[index]) begin
      band_add(bank, event_item, null, index, 0, 1, BandPairPhi[index], BandPairZ);
    end
    band_add(bank, event_item, chain, 3, 0, 2, BandTrackPhi[1], BandTrackZ[1]);
    link = 4;
    foreach (BandTrackPhi[index]) begin
      if (index == 1) continue;
      band_add(bank, event_item, chain, link, 2, index + 1, BandTrackPhi[index], BandTrackZ[index]);
      link++;
    end
    interior_trailers(event_item);
    return chain;
  endfunction

  // L2 to L6 on links 3 to 7 in one cycle
  function automatic edge_chain band_track_event(const_bank_t bank, longint phi[5],
                                                 int unsigned at_cycle, output tb_event event_item);
    edge_chain chain;
    chain = new();
    event_item = new(random_tag());
    foreach (phi[index]) begin
      band_add(bank, event_item, chain, 3 + index, at_cycle, index + 1, phi[index],
               BandTrackZ[index]);
    end
    interior_trailers(event_item);
    return chain;
  endfunction

  // L1 to L6 on links 0 to 5 in cycle 2
  function automatic edge_chain band_six_event(const_bank_t bank, longint phi[6], int z[6],
                                               output tb_event event_item);
    edge_chain chain;
    chain = new();
    event_item = new(random_tag());
    foreach (phi[index]) band_add(bank, event_item, chain, index, 2, index, phi[index], z[index]);
    interior_trailers(event_item);
    return chain;
  endfunction

  // 128 stubs of one layer in the lower edge band of region 1, 16 per cycle from cycle 0 on links
  // 8 to 23. L1 stubs alternate in the sign of z, so both halves take them.
  function automatic tb_event band_flooded(const_bank_t bank, tb_event base, int unsigned layer);
    tb_event event_item;
    event_item = new(base.tag);
    foreach (base.stubs[index]) begin
      void'(event_item.add_stub(base.stubs[index].link, base.stubs[index].cycle,
                                base.stubs[index].word));
    end
    for (int unsigned stub = 0; stub < BandFloodStubs; stub++) begin
      int z;
      if (layer == 0) begin
        z = BandL1FloodZ + int'((BandFloodZStep * stub) % BandL1FloodZSpread);
        if (stub % 2 == 1) z = -z;
      end else begin
        z = BandL3FloodZ + int'((BandFloodZStep * stub) % BandL3FloodZSpread);
      end
      band_add(bank, event_item, null, BandFloodLink + stub % BandFloodLinks, stub / BandFloodLinks,
               layer, longint'(BandFloodRegion) * RegionSpan +
               longint'((BandFloodStep * stub) % BandFloodSpread), z);
    end
    interior_trailers(event_item);
    return event_item;
  endfunction

  task automatic band_run(tb_event event_item, output tb_rules_pkg::tb_port_event seen,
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
    seen = corner_tracks[0];
    out = sb.state.history[first];
  endtask

  // stubs of a word, from the model's sent track of the same canonical id
  function automatic bit band_stubs(gct_model_pkg::slot_out out, track_word_t track,
                                    output origin_t stubs[$]);
    stubs = {};
    foreach (out.sent[index]) begin
      if (out.sent[index].cid != track.cid) continue;
      edge_track_stubs(out.sent[index], stubs);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void band_show(tb_rules_pkg::tb_port_event seen,
                                    gct_model_pkg::slot_out out);
    header_word_t header;
    header = seen.words[0];
    $display("  %0d tracks, truncation flags %06b", seen.words.size() - 1, header.flags);
    for (int unsigned word = 1; word < seen.words.size(); word++) begin
      track_word_t track;
      origin_t stubs[$];
      string text;
      track = seen.words[word];
      text = "";
      if (band_stubs(out, track, stubs)) begin
        foreach (stubs[index]) begin
          text = {text, $sformatf(" %0d/%0d", stubs[index].link, stubs[index].cycle)};
        end
      end
      $display("  track %03h hits %06b rinv %0d d0 %0d, link/cycle:%s", track.cid, track.hit,
               longint'(track.rinv), longint'(track.d0), text);
    end
  endfunction

  // Exactly one word shares two stubs or more with the track, and no two words share two stubs.
  // The words that hold the track are handed back.
  function automatic void band_once(string name, tb_rules_pkg::tb_port_event seen,
                                    gct_model_pkg::slot_out out, origin_t track_stubs[$],
                                    ref string problems[$],
                                    output logic [TrackW-1:0] holding[$]);
    origin_t stubs[MaxTracks][$];
    cid_t cids[MaxTracks];
    int unsigned tracks;

    holding = {};
    tracks = seen.words.size() - 1;
    for (int unsigned word = 0; word < tracks; word++) begin
      track_word_t track;
      track = seen.words[word+1];
      cids[word] = track.cid;
      if (!band_stubs(out, track, stubs[word]))
        problems.push_back($sformatf("%s: track %03h is not among the model's tracks", name,
                                     track.cid));
      if (edge_shared(stubs[word], track_stubs) >= 2) holding.push_back(seen.words[word+1]);
    end

    for (int unsigned word = 0; word < tracks; word++) begin
      for (int unsigned other = word + 1; other < tracks; other++) begin
        int unsigned shared;
        shared = edge_shared(stubs[word], stubs[other]);
        if (shared >= 2)
          problems.push_back($sformatf("%s: tracks %03h and %03h share %0d stubs", name,
                                       cids[word], cids[other], shared));
      end
    end
    if (holding.size() != 1)
      problems.push_back($sformatf("%s: %0d words hold two stubs of the track, expected 1", name,
                                   holding.size()));
  endfunction

  // words of a region that share fewer than two stubs with the track
  function automatic void band_region_rest(tb_rules_pkg::tb_port_event seen,
                                           gct_model_pkg::slot_out out, int unsigned region,
                                           origin_t track_stubs[$],
                                           output logic [TrackW-1:0] words[$]);
    words = {};
    for (int unsigned word = 1; word < seen.words.size(); word++) begin
      track_word_t track;
      origin_t stubs[$];
      track = seen.words[word];
      if (track.cid.region != region) continue;
      void'(band_stubs(out, track, stubs));
      if (edge_shared(stubs, track_stubs) < 2) words.push_back(seen.words[word]);
    end
  endfunction

  function automatic void band_verdict(string name, string problems[$]);
    foreach (problems[index]) $display("%s", problems[index]);
    if (problems.size() > 0) fail(problems[0]);
    $display("%s: the track is sent once", name);
  endfunction

  task automatic band_single(string name, tb_event event_item, edge_chain chain,
                             output gct_model_pkg::slot_out out);
    tb_rules_pkg::tb_port_event seen;
    logic [TrackW-1:0] holding[$];
    string problems[$];
    band_run(event_item, seen, out);
    $display("%s", name);
    band_show(seen, out);
    band_once(name, seen, out, chain.stubs, problems, holding);
    band_verdict(name, problems);
  endtask

  // The same event alone and beside the flood of region 1. The words that hold the track, and
  // every word of the regions other than 1 and 0, must be equal in both runs.
  task automatic band_flood_pair(string name, tb_event quiet, tb_event flooded, edge_chain chain);
    tb_rules_pkg::tb_port_event seen[2];
    gct_model_pkg::slot_out out[2];
    logic [TrackW-1:0] quiet_holding[$];
    logic [TrackW-1:0] flooded_holding[$];
    string problems[$];
    int unsigned neighbour;

    neighbour = (BandFloodRegion + NumRegions - 1) % NumRegions;
    band_run(quiet, seen[0], out[0]);
    band_run(flooded, seen[1], out[1]);
    $display("%s, alone", name);
    band_show(seen[0], out[0]);
    band_once({name, " alone"}, seen[0], out[0], chain.stubs, problems, quiet_holding);
    $display("%s, beside the flood", name);
    band_show(seen[1], out[1]);
    band_once({name, " beside the flood"}, seen[1], out[1], chain.stubs, problems,
              flooded_holding);

    if (flooded_holding != quiet_holding)
      problems.push_back($sformatf("%s: the track's words differ beside the flood", name));
    for (int unsigned region = 0; region < NumRegions; region++) begin
      logic [TrackW-1:0] quiet_words[$];
      logic [TrackW-1:0] flooded_words[$];
      if (region == BandFloodRegion || region == neighbour) continue;
      edge_region_words(seen[0], region, quiet_words);
      edge_region_words(seen[1], region, flooded_words);
      if (flooded_words != quiet_words)
        problems.push_back($sformatf("%s: region %0d sends %0d words alone and %0d others flooded",
                                     name, region, quiet_words.size(), flooded_words.size()));
    end
    band_verdict(name, problems);
  endtask

  task automatic test_flood_far_edge();
    const_bank_t bank;
    tb_event quiet;
    edge_chain chain;
    bank = build_defaults();
    chain = band_far_event(bank, quiet);
    band_flood_pair("flood far edge", quiet, band_flooded(bank, quiet, 2), chain);
  endtask

  task automatic test_flood_band_places();
    const_bank_t bank;
    tb_event quiet;
    edge_chain chain;
    bank = build_defaults();
    chain = band_track_event(bank, BandTrackPhi, 2, quiet);
    band_flood_pair("flood band places", quiet, band_flooded(bank, quiet, 2), chain);
  endtask

  task automatic test_flood_band_guest();
    const_bank_t bank;
    tb_event quiet;
    edge_chain chain;
    bank = build_defaults();
    chain = band_track_event(bank, BandLowTrackPhi, 4, quiet);
    band_flood_pair("flood band guest", quiet, band_flooded(bank, quiet, 0), chain);
  endtask

  task automatic test_boundary_remote_truncation();
    const_bank_t bank;
    tb_event event_item;
    edge_chain chain;
    gct_model_pkg::slot_out out;
    int unsigned memory;
    bank = build_defaults();
    chain = band_track_event(bank, BandLowTrackPhi, 4, event_item);
    foreach (BandPortPhi[index]) begin
      band_add(bank, event_item, null, BandPortLink + index, BandPortCycle, 3, BandPortPhi[index],
               0);
    end
    interior_trailers(event_item);
    memory = int'(mem_of_layer(3, 1'b0));
    out = preview_event(event_item, bank);
    if (out.port_trunc[memory] != 1)
      fail($sformatf("the model refuses %0d copies in the L4 memory of region 0, expected 1",
                     out.port_trunc[memory]));
    band_single("boundary remote truncation", event_item, chain, out);
  endtask

  task automatic test_boundary_late_triplet();
    tb_event event_item;
    edge_chain chain;
    gct_model_pkg::slot_out out;
    if (TbBuild != BUILD_DISPLACED) fail("boundary_late_triplet needs the displaced build");
    chain = band_six_event(build_defaults(), BandTripletPhi, BandTripletZ, event_item);
    band_single("boundary late triplet", event_item, chain, out);
  endtask

  task automatic test_boundary_l1_across();
    tb_event event_item;
    edge_chain chain;
    gct_model_pkg::slot_out out;
    chain = band_six_event(build_defaults(), BandAcrossPhi, BandAcrossZ, event_item);
    band_single("boundary L1 across", event_item, chain, out);
  endtask

  task automatic test_boundary_displaced_across();
    tb_event event_item;
    edge_chain chain;
    gct_model_pkg::slot_out out;
    if (TbBuild != BUILD_DISPLACED) fail("boundary_displaced_across needs the displaced build");
    chain = band_six_event(build_defaults(), BandDisplacedPhi, BandDisplacedZ, event_item);
    band_single("boundary displaced across", event_item, chain, out);
  endtask
