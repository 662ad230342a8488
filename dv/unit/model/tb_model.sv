module tb_model;

  import gct_pkg::*;
  import gct_const_pkg::*;
  import gct_model_pkg::*;

  localparam int unsigned WatchdogTime = 1_000_000;
  localparam logic [TagW-1:0] Tag = 12'hABC;
  localparam logic [31:0] Poly = 32'h04C1_1DB7;

  int unsigned checks;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      $display("FAIL %s", what);
      $fatal(1, "model unit test failed");
    end
  endtask

  function automatic bit [31:0] crc_bitwise(bit [31:0] crc, bit [63:0] data, int unsigned num_bits);
    for (int index = int'(num_bits) - 1; index >= 0; index--) begin
      bit feedback;
      feedback = crc[31] ^ data[index];
      crc = crc << 1;
      if (feedback) crc = crc ^ Poly;
    end
    return crc;
  endfunction

  function automatic stub_word_t make_stub(int unsigned layer, int unsigned r, int unsigned region,
                                           int unsigned local_phi, int z);
    stub_word_t word;
    word = '0;
    word.module_id = 8'h5A;
    word.layer = LayerW'(layer);
    word.r = RadiusW'(r);
    word.phi = {RegionW'(region), PhiLocalW'(local_phi)};
    word.z = ZW'(z);
    word.bend = 5'sd3;
    return word;
  endfunction

  // header, stubs and trailer with a crc from the bitwise loop
  function automatic void make_frame(slot_in in, int unsigned link, bit [TagW-1:0] tag,
                                     int unsigned cycles[$], stub_word_t stubs[$],
                                     int unsigned trailer, bit corrupt);
    bit [31:0] crc;
    in.enable[link] = 1'b1;
    in.put_header(link, 0, tag);
    crc = crc_bitwise(32'hFFFF_FFFF, 64'(32'(tag)), 32);
    foreach (stubs[index]) begin
      in.put_stub(link, cycles[index], stubs[index]);
      crc = crc_bitwise(crc, stubs[index], 64);
    end
    in.put_trailer(link, trailer, corrupt ? ~crc : crc);
  endfunction

  function automatic origin_t origin_of(int unsigned link, int unsigned cycle);
    origin_t origin;
    origin.link  = LinkW'(link);
    origin.cycle = CycleW'(cycle);
    return origin;
  endfunction

  function automatic fitted_t make_track(int unsigned region, int unsigned stype,
                                         int unsigned index, int rinv, int unsigned chi2,
                                         bit [NumLayers-1:0] hit, int unsigned cycle_base);
    fitted_t track;
    track = '0;
    track.valid = 1'b1;
    track.cid = '{region: RegionW'(region), stype: TypeW'(stype), index: SeedIdxW'(index)};
    track.par.rinv = ParW'(rinv);
    track.chi2 = Chi2W'(chi2);
    track.hit = hit;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      if (hit[layer]) track.origin[layer] = origin_of(layer, cycle_base + layer);
    end
    return track;
  endfunction

  // the values the hand-worked cases rely on, independent of the generated defaults
  function automatic const_bank_t test_consts();
    const_bank_t consts;
    consts = DefaultConsts;
    consts.radius[2] = 12'd1000;
    consts.radius[3] = 12'd1360;
    consts.edge_band = 13'd1024;
    consts.z_band = 14'd80;
    consts.min_layers = 3'd2;
    for (int unsigned stype = 0; stype < NumSeedTypes; stype++) begin
      consts.weight[stype] = 4'd1;
      consts.pair_dphi[stype] = 16'd900;
      consts.pair_dz[stype] = 16'd3505;
      consts.gap_base[stype] = 13'd234;
      consts.gap_recip[stype][16] = 18'd67109;
      consts.rinv_max[stype] = 17'd48704;
      consts.z0_max[stype] = 17'd9600;
      consts.win_phi[stype][2] = 16'd93;
      consts.win_phi[stype][3] = 16'd193;
      consts.win_z[stype][2] = 16'd621;
      consts.win_z[stype][3] = 16'd2795;
      consts.cov_init[stype] = {24'd65536, 24'd4096, 24'd4096, 24'd4096};
      for (int unsigned region = 0; region < NumRegions; region++) begin
        consts.match_quota[region][stype] = 5'd16;
        consts.fit_quota[region][stype]   = 4'd6;
      end
    end
    consts.var_phi[0] = 24'd64;
    consts.var_z[0] = 24'd5461;
    consts.fit_recip[25] = 18'd119411;
    consts.region_cap = {NumRegions{7'd8}};
    return consts;
  endfunction

  task automatic test_crc();
    gct_model model;
    stub_word_t stubs[$];
    bit [31:0] expected;
    bit [31:0] text;

    model = new();

    text  = model.crc32_update(32'hFFFF_FFFF, 64'h3132_3334_3536_3738, 8);
    text  = model.crc32_update(text, 64'h39, 1);
    check(text == 32'h0376_E6E7, "crc check value of 123456789");

    stubs.push_back(64'h0123_4567_89AB_CDEF);
    stubs.push_back(64'hFEDC_BA98_7654_3210);
    stubs.push_back(make_stub(2, 1000, 3, 777, -55));
    expected = crc_bitwise(32'hFFFF_FFFF, 64'h0000_0ABC, 32);
    foreach (stubs[index]) expected = crc_bitwise(expected, stubs[index], 64);
    check(model.crc32(32'h0000_0ABC, stubs) == expected, "crc of a three-stub frame");
  endtask

  task automatic test_route();
    gct_model model;
    slot_in in;
    slot_out out;
    int unsigned cycles[$];
    stub_word_t stubs[$];
    header_word_t header;
    readout_head_t head;
    readout_counts_t counts;

    model = new();
    model.set_const(1'b0, test_consts());
    in = new();
    in.threshold = 2;

    cycles = '{3, 6, 8};
    stubs.push_back(make_stub(0, 460, 2, 100, 10));
    stubs.push_back(make_stub(6, 500, 2, 200, 0));
    stubs.push_back(make_stub(3, 1360, 7, 16000, -300));
    make_frame(in, 5, Tag, cycles, stubs, 20, 1'b0);

    cycles = '{4};
    stubs  = {};
    stubs.push_back(make_stub(4, 1720, 4, 6000, 0));
    make_frame(in, 7, Tag, cycles, stubs, 71, 1'b1);

    out = model.run_slot(in);
    check(out.valid && out.tag == Tag && out.number == 0, "route slot valid");
    check(out.link_fail[5][0] + out.link_fail[5][1] + out.link_fail[5][2] == 0, "link 5 passes");
    check(out.link_fail[7][0] == 0 && out.link_fail[7][1] == 1 && out.link_fail[7][2] == 0,
          "link 7 fails on crc only");
    check(out.link_err == 24'h00_0080, "link error mask");
    check(out.unrouted == 1, "layer 6 stub unrouted");

    for (int unsigned m = 0; m < NumMems; m++) begin
      int unsigned expected;
      expected = (m == 16 || m == 17 || m == 8 || m == 9 || m == 61 || m == 5) ? 1 : 0;
      check(out.mem[m].size() == expected, $sformatf("memory %0d holds %0d", m, expected));
    end

    check(out.mem[16][0].phi == 100 && out.mem[16][0].primary, "home copy l1 minus");
    check(out.mem[17][0].phi == 100 && out.mem[17][0].primary, "home copy l1 plus");
    check(out.mem[8][0].phi == 16484 && !out.mem[8][0].primary, "secondary copy l1 minus");
    check(out.mem[9][0].phi == 16484 && !out.mem[9][0].primary, "secondary copy l1 plus");
    check(out.mem[16][0].origin == origin_of(5, 3), "origin of the l1 copy");
    check(out.mem[16][0].z == 10 && out.mem[16][0].r == 460 && out.mem[16][0].bend == 3,
          "stored fields of the l1 copy");
    check(out.mem[61][0].phi == 16000 && out.mem[61][0].primary, "home copy l4 region 7");
    check(out.mem[5][0].phi == -384 && !out.mem[5][0].primary, "wrapped copy l4 region 0");
    check(out.mem[5][0].origin == origin_of(5, 8), "origin of the l4 copy");

    check(out.words.size() == 1, "header only");
    header = out.words[0];
    check(header.tag == Tag && header.number == 0 && header.count == 0, "header fields");
    check(header.link_err == 24'h00_0080 && header.flags == '0 && header.spare == '0,
          "header mask and flags");

    head = out.record[0];
    check(head.kind == ReadoutKindEvent && head.tag == Tag && head.link_err == 24'h00_0080,
          "record word 0");
    counts = {out.record[1], out.record[2], out.record[3]};
    check(counts.unrouted == 1 && counts.router_port == 0 && counts.page_drop == 0,
          "record counts");

    in.threshold = 3;
    out = model.run_slot(in);
    check(!out.valid && out.number == 1, "slot without majority is empty");
    out = model.run_slot(in);
    check(!out.valid && out.number == 2, "event number counts empty slots");
  endtask

  task automatic test_link_checks();
    gct_model model;
    slot_in in;
    slot_out out;
    int unsigned cycles[$];
    stub_word_t stubs[$];

    model = new();
    model.set_const(1'b0, test_consts());
    in = new();
    in.threshold = 1;
    cycles = '{5};
    stubs.push_back(make_stub(2, 1000, 6, 3000, 0));

    make_frame(in, 0, Tag, cycles, stubs, 30, 1'b0);
    make_frame(in, 1, 12'h123, cycles, stubs, 30, 1'b0);
    make_frame(in, 2, Tag, cycles, stubs, 30, 1'b0);
    in.frame_valid[2][30] = 1'b0;
    make_frame(in, 3, Tag, cycles, stubs, 30, 1'b0);
    in.put_stub(3, 31, stubs[0]);
    make_frame(in, 4, Tag, cycles, stubs, 30, 1'b0);
    in.put_trailer(4, 40, in.frame[4][30]);
    make_frame(in, 5, 12'h777, cycles, stubs, 30, 1'b1);
    in.enable[5] = 1'b0;

    out = model.run_slot(in);
    check(out.valid && out.tag == Tag, "tag of the lowest link with a majority");
    check(out.link_err == 24'h00_001E, "failing links");
    check(out.link_fail[1][0] == 1 && out.link_fail[1][1] == 0 && out.link_fail[1][2] == 0,
          "wrong tag fails the header check only");
    check(out.link_fail[2][0] == 0 && out.link_fail[2][1] == 0 && out.link_fail[2][2] == 1,
          "missing trailer fails the frame check");
    check(out.link_fail[3][2] == 1 && out.link_fail[3][1] == 0, "stub after the trailer");
    check(out.link_fail[4][2] == 1 && out.link_fail[4][1] == 0, "second trailer");
    check(out.link_fail[5][0] + out.link_fail[5][1] + out.link_fail[5][2] == 0,
          "disabled link ignored");
    check(out.mem[52].size() == 1 && out.mem[52][0].origin == origin_of(0, 5),
          "only the passed link contributes");
  endtask

  task automatic test_port_budget();
    gct_model model;
    slot_in   in;
    slot_out  out;

    model = new();
    model.set_const(1'b0, test_consts());
    in = new();
    in.threshold = 1;

    // six links in one cycle to l3 of region 1, then 40 cycles of one stub
    for (int unsigned link = 0; link < 6; link++) begin
      int unsigned cycles[$];
      stub_word_t  stubs [$];
      cycles.push_back(2);
      stubs.push_back(make_stub(2, 1000, 1, 4000 + link, 0));
      if (link == 0) begin
        for (int unsigned cycle = 3; cycle < 43; cycle++) begin
          cycles.push_back(cycle);
          stubs.push_back(make_stub(2, 1000, 1, 5000 + cycle, 0));
        end
      end
      make_frame(in, link, Tag, cycles, stubs, 50, 1'b0);
    end

    out = model.run_slot(in);
    check(out.port_trunc[12] == 2, "two copies beyond rank 3 refused");
    check(out.mem[12].size() == MemDepth, "memory full");
    check(out.budget_trunc[12] == 40 - (MemDepth - 4), "copies past 32 refused");
    check(out.mem[12][3].origin == origin_of(3, 2), "rank 3 stored");
    check(out.mem[12][4].origin == origin_of(0, 3), "next cycle follows");
    check(out.words[0][76] && out.words[0][75] && out.words[0][74:71] == '0, "router flags");
  endtask

  task automatic test_seed();
    gct_model model;
    slot_in in;
    slot_out out;
    int unsigned cycles[$];
    stub_word_t stubs[$];
    seed_t seed;
    cand_t cand;
    track_word_t word;
    header_word_t header;

    model = new();
    model.set_const(1'b0, test_consts());
    in = new();
    in.threshold = 1;

    cycles = '{1, 2, 4, 5, 6};
    stubs.push_back(make_stub(0, 460, 0, 5000, 800));
    stubs.push_back(make_stub(1, 710, 0, 5100, 1240));
    stubs.push_back(make_stub(2, 1000, 0, 5217, 1750));
    stubs.push_back(make_stub(2, 1000, 0, 5215, 1750));
    stubs.push_back(make_stub(3, 1360, 0, 5360, 2384));
    make_frame(in, 0, Tag, cycles, stubs, 9, 1'b0);

    out = model.run_slot(in);
    check(out.mem[1].size() == 1 && out.mem[3].size() == 1 && out.mem[0].size() == 0,
          "seed stubs in the plus half only");
    check(out.seeds[0][0].size() == 0 && out.seeds[0][1].size() == 1, "one seed of type 1");
    seed = out.seeds[0][1][0];
    check(seed.par.rinv == -6554, "seed rinv");
    check(seed.par.tanl == 7208, "seed tanl");
    check(seed.par.phi0 == 19263, "seed phi0");
    check(seed.par.z0 == -75, "seed z0");
    check(seed.inner_addr == 0 && seed.outer_addr == 0, "seed addresses");

    check(out.grants.size() == 1 && out.grants[0] == 1, "one pass to requester 1");
    check(out.cands[0].size() == 1, "one candidate");
    cand = out.cands[0][0];
    check(cand.cid == cid_t'{region: 0, stype: 1, index: 0}, "candidate id");
    check(cand.hit == 6'b001111, "candidate hit mask");
    check(cand.stub[2].phi == 5217 && cand.stub[2].origin == origin_of(0, 4),
          "l3 tie goes to the lower address");
    check(cand.stub[3].origin == origin_of(0, 6), "l4 match");
    check(cand.stub[0].origin == origin_of(0, 1) && cand.stub[1].origin == origin_of(0, 2),
          "own stubs captured");

    check(out.lane[0][6].valid && !out.lane[0][0].valid, "admitted to the first type 1 slot");
    check(out.fitted[0][6].valid && out.fitted[0][6].hit == 6'b001111, "fitted track");
    check(out.words.size() == 2, "header and one track");
    header = out.words[0];
    check(header.count == 1, "track count");
    word = out.words[1];
    check(word.cid == cand.cid && word.hit == cand.hit && word.d0 == 0 && word.spare == 0,
          "track word fields");
    check(word.chi2 == out.fitted[0][6].chi2 && word.rinv == out.fitted[0][6].par.rinv,
          "track word carries the fit");
  endtask

  task automatic test_grant();
    gct_model model;
    int unsigned order[$];
    int unsigned expected[$];

    model = new();
    model.set_const(1'b0, test_consts());
    model.grant('{3, 1, 4}, '{2, 1, 3}, order);
    expected = '{0, 0, 1, 2, 2, 2, 0, 2};
    check(order == expected, "grant sequence of three requesters");
    check(model.arb_ptr == 0 && model.arb_credit == 0, "pointer and credit after the sequence");

    model.grant('{60, 60, 60}, '{2, 1, 3}, order);
    check(order.size() == MatchPasses, "grants stop at 112");
    check(order[108] == 0 && order[109] == 0 && order[110] == 1 && order[111] == 2,
          "last grants of a full event");
    check(model.arb_ptr == 2 && model.arb_credit == 2, "credit carried to the next event");

    model.grant('{1, 0, 1}, '{2, 1, 3}, order);
    expected = '{2, 0};
    check(order == expected, "carried credit used first");
    check(model.arb_ptr == 1 && model.arb_credit == 0, "pointer after the carried visit");
  endtask

  task automatic test_duplicates();
    gct_model model;
    slot_out out;
    const_bank_t consts;

    model = new();
    model.set_const(1'b0, test_consts());
    out = new();
    out.fitted[0][0] = make_track(0, 0, 0, 20, 200, 6'b001111, 10);
    out.fitted[0][1] = make_track(0, 0, 1, 10, 100, 6'b000111, 10);
    out.fitted[3][6] = make_track(3, 1, 0, -5, 50, 6'b111100, 30);
    out.fitted[3][6].origin[2] = origin_of(2, 12);
    out.fitted[5][0] = make_track(5, 0, 0, 7, 300, 6'b110011, 50);
    out.fitted[5][6] = make_track(5, 1, 0, 6, 300, 6'b110011, 50);

    model.remove_duplicates(out);
    check(out.removed[0][0] && !out.removed[0][1], "higher chi-square removed");
    check(!out.removed[3][6], "one shared stub is no duplicate");
    check(!out.removed[5][0] && out.removed[5][6], "equal chi-square, higher id removed");
    check(out.dup_removed[0] == 1 && out.dup_removed[5] == 1 && out.dup_removed[3] == 0,
          "duplicates counted per region");

    model.rank(out);
    check(out.sent.size() == 3, "three tracks sent");
    check(out.sent[0].cid == cid_t'{region: 3, stype: 1, index: 0} && out.sent[1].cid == cid_t
'{region: 5, stype: 0, index: 0} && out.sent[2].cid == cid_t'{region: 0, stype: 0, index: 1},
          "rank by magnitude of rinv");

    consts = test_consts();
    consts.region_cap[5] = 0;
    model.set_const(1'b1, consts);
    model.swap();
    out.sent = {};
    model.rank(out);
    check(out.sent.size() == 2 && out.region_cap[5] == 1, "region cap of zero drops the track");
  endtask

  task automatic test_fit();
    gct_model model;
    fit_state state;
    helix_t par;
    stub_t hit;

    model = new();
    model.set_const(1'b0, test_consts());
    par = '0;
    state = model.fit_start(0, par);
    hit = '0;
    hit.phi = 16'sd25;
    hit.z = 15'sd4;
    hit.r = '0;
    model.fit_update(state, 0, hit);

    check(state.chi2_layer[0] == 154, "chi-square of one update");
    check(state.x[0] == 0 && state.x[1] == 98 && state.x[2] == 0 && state.x[3] == 30,
          "state after one update");
    check(
        state.p[0][0] == 4096 && state.p[1][1] == 64 && state.p[2][2] == 4096 &&
          state.p[3][3] == 5048,
        "variances after one update");
    check(state.p[0][1] == 0 && state.p[1][3] == 0 && state.p[2][3] == 0,
          "covariances after one update");
  endtask

  // series and prediction of fit step 2 against values worked out by hand
  task automatic test_arc();
    longint series[15][2] = '{
        '{0, 0},
        '{362, 0},
        '{363, 2},
        '{-363, 2},
        '{-364, 2},
        '{20116, 2609},
        '{-20116, 2609},
        '{25542, 4277},
        '{25683, 4325},
        '{-25684, 4325},
        '{131039, 402854},
        '{-131040, 402868},
        '{131071, 403281},
        '{131072, 403295},
        '{-131072, 403295}
    };
    longint helix[15][5] = '{
        '{0, 1000, 0, -50, 2160},
        '{10, 5000, 3, 7, 460},
        '{-3233, 0, 0, 0, 460},
        '{3229, 0, 0, 0, 460},
        '{48704, 30000, 25000, -9000, 2160},
        '{-48704, 30000, -25000, 9000, 2160},
        '{48704, 30000, -24991, 9000, 2160},
        '{48704, 0, 131071, 0, 460},
        '{-48704, 0, -131072, 0, 460},
        '{1000, -2000, -131072, 100, 1},
        '{131071, 0, 131071, 0, 4095},
        '{-131072, 0, -131072, 0, 4095},
        '{131071, 131071, 131071, 131071, 4095},
        '{-131072, -131072, -131072, -131072, 4095},
        '{-131072, 131071, -131072, 131071, 4095}
    };
    longint predicted[15][2] = '{
        '{1000, -50},
        '{4999, 10},
        '{363, 0},
        '{-363, 0},
        '{3892, 98209},
        '{56108, -98209},
        '{3892, -98170},
        '{-5474, 117843},
        '{5474, -117844},
        '{-2000, -156},
        '{-131072, 131071},
        '{131071, -131072},
        '{-131072, 131071},
        '{131071, -131072},
        '{131071, -131072}
    };
    longint p1, p2, w, w_max;
    real angle, turn, path, miss, worst_phi, worst_z;
    gct_model model;
    fit_state state;
    helix_t par;
    stub_t hit;

    foreach (series[index]) begin
      w = arc_series(series[index][0]);
      check(w == series[index][1], $sformatf("series at a %0d is %0d", series[index][0], w));
    end

    foreach (helix[index]) begin
      fit_predict(helix[index][0], helix[index][1], helix[index][2], helix[index][3],
                  helix[index][4], p1, p2);
      check(p1 == predicted[index][0] && p2 == predicted[index][1], $sformatf(
            "prediction %0d is %0d %0d", index, p1, p2));
    end

    // the series stays bounded over the whole range of a
    w_max = 0;
    for (longint a = -(longint'(1) <<< 17); a <= (longint'(1) <<< 17); a++) begin
      w = arc_series(a);
      if (w > w_max) w_max = w;
      if (w < 0) w_max = -1;
    end
    check(w_max == 403295, $sformatf("largest series value %0d", w_max));

    // within one phi0 LSB of the exact circle up to 0.31 rad, and two z0 LSB on the path.
    // r is 4096, past the stub range, so that a equals rinv and b is 8 * tanl.
    worst_phi = 0.0;
    worst_z   = 0.0;
    for (longint a = -25867; a <= 25867; a++) begin
      angle = real'(a) * $acos(-1.0) / 262144.0;
      turn  = $asin(angle) * 262144.0 / $acos(-1.0);
      path  = (a == 0) ? 100000.0 : 100000.0 * $asin(angle) / angle;
      fit_predict(a, 0, 12500, 0, 4096, p1, p2);
      miss = real'(p1) + turn;
      if (miss < 0.0) miss = -miss;
      if (miss > worst_phi) worst_phi = miss;
      miss = real'(p2) - path;
      if (miss < 0.0) miss = -miss;
      if (miss > worst_z) worst_z = miss;
    end
    check(worst_phi <= 1.0 && worst_z <= 2.0, $sformatf(
          "exact circle within %f phi0 and %f z0 LSB", worst_phi, worst_z));

    // a stub on the prediction leaves the helix and gives a chi-square of 0
    model = new();
    model.set_const(1'b0, test_consts());
    par = '{rinv: 18'sd48704, phi0: 18'sd30004, tanl: 18'sd25000, z0: -18'sd9001};
    state = model.fit_start(0, par);
    hit = '0;
    hit.phi = 16'sd974;
    hit.z = 15'sd12276;
    hit.r = 12'd2160;
    model.fit_update(state, 5, hit);
    check(state.chi2_layer[5] == 0, "chi-square of a stub on the circle");
    check(state.x[0] == 48704 && state.x[1] == 30004 && state.x[2] == 25000 && state.x[3] == -9001,
          "helix kept by a stub on the circle");
  endtask

  initial begin
    #(WatchdogTime);
    $display("FAIL watchdog");
    $fatal(1, "watchdog");
  end

  initial begin
    checks = 0;
    test_crc();
    test_route();
    test_link_checks();
    test_port_budget();
    test_seed();
    test_grant();
    test_duplicates();
    test_fit();
    test_arc();
    $display("PASS model unit test, %0d checks", checks);
    $finish;
  end

endmodule
