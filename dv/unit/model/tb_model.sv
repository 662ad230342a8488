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
    int unsigned gap_base[NumSeedTypes] = '{234, 234, 274, 274, 344, 344, 424, 784};
    int unsigned gap_recip[NumSeedTypes] = '{
        67109, 67109, 57852, 57852, 46603, 46603, 38130, 20972
    };
    int unsigned fit_quota[NumSeedTypes] = '{3, 3, 1, 1, 1, 1, 1, 1};
    int unsigned win_phi[NumLayers] = '{560, 290, 93, 193, 120, 120};
    int unsigned win_z[NumLayers] = '{4215, 2909, 621, 2795, 800, 800};

    consts = DefaultConsts;
    consts.radius = {12'd2160, 12'd1720, 12'd1360, 12'd1000, 12'd710, 12'd460};
    consts.edge_band = 13'd1024;
    consts.z_band = 14'd80;
    consts.min_layers = 3'd2;
    for (int unsigned stype = 0; stype < NumSeedTypes; stype++) begin
      consts.weight[stype] = 4'd1;
      consts.pair_dphi[stype] = 16'd900;
      consts.pair_dz[stype] = 16'd3505;
      consts.gap_base[stype] = GapBaseW'(gap_base[stype]);
      consts.gap_recip[stype][16] = RecipW'(gap_recip[stype]);
      consts.rinv_max[stype] = 17'd48704;
      consts.z0_max[stype] = 17'd9600;
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        consts.win_phi[stype][layer] = WindowW'(win_phi[layer]);
        consts.win_z[stype][layer] = WindowW'(win_z[layer]);
      end
      consts.cov_init[stype] = {24'd65536, 24'd4096, 24'd4096, 24'd4096};
      for (int unsigned region = 0; region < NumRegions; region++) begin
        consts.match_quota[region][stype] = 5'd16;
        consts.fit_quota[region][stype]   = FitQuotaW'(fit_quota[stype]);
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
    make_frame(in, 6, Tag, cycles, stubs, 30, 1'b0);
    in.frame_valid[6][0] = 1'b0;
    in.put_header(6, 3, Tag);
    make_frame(in, 7, Tag, cycles, stubs, 30, 1'b0);
    in.put_header(7, 8, Tag);

    out = model.run_slot(in);
    check(out.valid && out.tag == Tag, "tag of the lowest link with a majority");
    check(out.link_err == 24'h00_00DE, "failing links");
    check(out.link_fail[1][0] == 1 && out.link_fail[1][1] == 0 && out.link_fail[1][2] == 0,
          "wrong tag fails the header check only");
    check(out.link_fail[2][0] == 0 && out.link_fail[2][1] == 0 && out.link_fail[2][2] == 1,
          "missing trailer fails the frame check");
    check(out.link_fail[3][2] == 1 && out.link_fail[3][1] == 0, "stub after the trailer");
    check(out.link_fail[4][2] == 1 && out.link_fail[4][1] == 0, "second trailer");
    check(out.link_fail[5][0] + out.link_fail[5][1] + out.link_fail[5][2] == 0,
          "disabled link ignored");
    check(out.link_fail[6][0] == 1 && out.link_fail[6][2] == 1,
          "late header without a header in cycle 0 fails the header and frame checks");
    check(out.link_fail[7][0] == 0 && out.link_fail[7][2] == 1,
          "second header fails the frame check");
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

  // region 1's l3 memory takes copies of region 0's upper edge band on links 0 to 2 and its own
  // stubs on links 3 to 5
  task automatic test_primary_rank();
    gct_model model;
    slot_in in;
    slot_out out;
    int unsigned order[6][2] = '{'{3, 2}, '{4, 2}, '{5, 2}, '{0, 2}, '{5, 3}, '{0, 3}};

    model = new();
    model.set_const(1'b0, test_consts());
    in = new();
    in.threshold = 1;
    for (int unsigned link = 0; link < 6; link++) begin
      int unsigned cycles[$];
      stub_word_t stubs[$];
      cycles.push_back(2);
      if (link < 3) stubs.push_back(make_stub(2, 1000, 0, 16000 + link, 0));
      else stubs.push_back(make_stub(2, 1000, 1, 4000 + link, 0));
      if (link == 0) begin
        cycles.push_back(3);
        stubs.push_back(make_stub(2, 1000, 0, 16100, 0));
      end
      if (link == 5) begin
        cycles.push_back(3);
        stubs.push_back(make_stub(2, 1000, 1, 4100, 0));
      end
      make_frame(in, link, Tag, cycles, stubs, 20, 1'b0);
    end
    out = model.run_slot(in);

    check(out.mem[12].size() == 6 && out.port_trunc[12] == 2 && out.budget_trunc[12] == 0,
          "two copies of region 0 beyond rank 3 refused");
    foreach (order[address]) begin
      check(out.mem[12][address].origin == origin_of(order[address][0], order[address][1]) &&
            out.mem[12][address].primary == (order[address][0] >= 3),
            $sformatf("address %0d of region 1 l3", address));
    end
    check(out.mem[12][3].phi == -384, "secondary copy at rank 3");
    check(out.mem[4].size() == 4 && out.port_trunc[4] == 0 && out.mem[4][1].origin == origin_of(
          1, 2) && out.mem[4][1].primary, "home memory of region 0 keeps every stub");
  endtask

  // ten copies of each edge band, then 25 stubs of region 1, into region 1's l3 memory
  task automatic test_band_limit();
    gct_model model;
    slot_in in;
    slot_out out;
    header_word_t header;
    int unsigned cycles[$];
    stub_word_t lower[$];
    stub_word_t upper[$];
    stub_word_t own[$];

    model = new();
    model.set_const(1'b0, test_consts());
    in = new();
    in.threshold = 1;
    for (int unsigned cycle = 0; cycle < 10; cycle++) begin
      cycles.push_back(cycle);
      lower.push_back(make_stub(2, 1000, 0, 16000 + cycle, 0));
      upper.push_back(make_stub(2, 1000, 2, 100 + cycle, 0));
    end
    make_frame(in, 0, Tag, cycles, lower, 60, 1'b0);
    make_frame(in, 1, Tag, cycles, upper, 60, 1'b0);
    cycles = {};
    for (int unsigned cycle = 12; cycle < 37; cycle++) begin
      cycles.push_back(cycle);
      own.push_back(make_stub(2, 1000, 1, 5000 + cycle, 0));
    end
    make_frame(in, 2, Tag, cycles, own, 60, 1'b0);
    out = model.run_slot(in);

    check(out.mem[12].size() == MemDepth && out.port_trunc[12] == 0, "memory full, no port loss");
    check(out.budget_trunc[12] == 13,
          "six copies of each band past 4 and one stub past 32 refused");
    for (int unsigned address = 0; address < 8; address++) begin
      check(out.mem[12][address].origin == origin_of(address % 2, address / 2) &&
            copy_class(out.mem[12][address]) == (address % 2 ? COPY_UPPER : COPY_LOWER),
            $sformatf("band copy at address %0d", address));
    end
    check(out.mem[12][8].origin == origin_of(2, 12) && out.mem[12][8].primary,
          "own stubs follow the fourth copy of each band");
    check(out.mem[12][MemDepth-1].origin == origin_of(2, 35), "24 own stubs stored");
    check(out.mem[4].size() == 10 && out.mem[20].size() == 10 && out.budget_trunc[4] == 0 &&
          out.budget_trunc[20] == 0, "no limit on primary copies");
    header = out.words[0];
    check(header.flags.router_budget && !header.flags.router_port, "budget flag alone");
  endtask

  // the bands share the ports that the primary copies of a cycle leave, and a full upper band
  // leaves the lower band its own places
  task automatic test_band_ports();
    gct_model model;
    slot_in in;
    slot_out out;
    int unsigned order[4] = '{8, 9, 10, 12};
    copy_class_e classes[4] = '{COPY_PRIMARY, COPY_LOWER, COPY_LOWER, COPY_UPPER};

    model = new();
    model.set_const(1'b0, test_consts());
    in = new();
    in.threshold = 1;

    // region 1's l3 memory: four upper-band copies in each of cycles 0 and 1, then a lower-band
    // copy in cycle 2
    for (int unsigned link = 0; link < 4; link++) begin
      int unsigned cycles[$];
      stub_word_t stubs[$];
      cycles = '{0, 1};
      stubs.push_back(make_stub(2, 1000, 2, 10 * link, 0));
      stubs.push_back(make_stub(2, 1000, 2, 10 * link + 5, 0));
      if (link == 0) begin
        cycles.push_back(2);
        stubs.push_back(make_stub(2, 1000, 0, 16200, 0));
      end
      make_frame(in, link, Tag, cycles, stubs, 20, 1'b0);
    end

    // region 5's l4 memory in cycle 10: an own stub on link 8, lower-band copies on links 9 to 11
    // and upper-band copies on links 12 to 14
    for (int unsigned link = 8; link < 15; link++) begin
      int unsigned cycles[$];
      stub_word_t stubs[$];
      cycles = '{10};
      if (link == 8) stubs.push_back(make_stub(3, 1360, 5, 8000, 0));
      else if (link < 12) stubs.push_back(make_stub(3, 1360, 4, 16000 + link, 0));
      else stubs.push_back(make_stub(3, 1360, 6, 200 + link, 0));
      make_frame(in, link, Tag, cycles, stubs, 20, 1'b0);
    end
    out = model.run_slot(in);

    check(out.mem[12].size() == 5 && out.port_trunc[12] == 4 && out.budget_trunc[12] == 0,
          "two upper-band ports in each cycle");
    for (int unsigned address = 0; address < 4; address++) begin
      check(out.mem[12][address].origin == origin_of(address % 2, address / 2) &&
            copy_class(out.mem[12][address]) == COPY_UPPER,
            $sformatf("upper-band copy at address %0d by link", address));
    end
    check(copy_class(out.mem[12][4]) == COPY_LOWER && out.mem[12][4].origin == origin_of(0, 2),
          "the lower-band copy stored after four upper-band copies");

    check(out.mem[45].size() == 4 && out.port_trunc[45] == 3 && out.budget_trunc[45] == 0,
          "one own stub, two lower-band and one upper-band copy stored");
    foreach (order[address]) begin
      check(out.mem[45][address].origin == origin_of(order[address], 10) &&
            copy_class(out.mem[45][address]) == classes[address],
            $sformatf("address %0d of region 5 l4 in rank order", address));
    end
  endtask

  // region 1 stores a lower-band copy, which forms no pair, and region 0 pairs the upper-band
  // copies of region 1's stubs after its own stubs
  task automatic test_band_pairs();
    gct_model model;
    slot_in in;
    slot_out out;
    int unsigned cycles[$];
    stub_word_t stubs[$];
    int unsigned inner;
    int unsigned outer;

    model = new();
    model.set_const(1'b0, test_consts());
    in = new();
    in.threshold = 1;

    // region 1: l3 copy of region 0 at -384, own l3 at 200 and l4 at 100
    cycles = '{0, 1, 2};
    stubs.push_back(make_stub(2, 1000, 0, 16000, 0));
    stubs.push_back(make_stub(2, 1000, 1, 200, 0));
    stubs.push_back(make_stub(3, 1360, 1, 100, 0));
    make_frame(in, 0, Tag, cycles, stubs, 20, 1'b0);
    out = model.run_slot(in);

    check(out.mem[12].size() == 2 && copy_class(out.mem[12][0]) == COPY_LOWER &&
          out.mem[12][1].primary && out.mem[13].size() == 1, "region 1 l3 and l4");
    check(out.seeds[1][4].size() == 1 && out.seeds[1][4][0].inner_addr == 1 &&
          out.seeds[1][4][0].outer_addr == 0, "the lower-band copy forms no pair");
    check(out.mem[4].size() == 2 && out.mem[4][0].primary &&
          copy_class(out.mem[4][1]) == COPY_UPPER && out.mem[5].size() == 1 &&
          copy_class(out.mem[5][0]) == COPY_UPPER, "region 0 l3 and l4");
    // region 0 visits its own l3 stub with primary l4 copies (none), then the copy with the l4
    // copy, and its own stub with the l4 copy last
    check(out.seeds[0][4].size() == 2 && out.seeds[0][4][0].inner_addr == 1 &&
          out.seeds[0][4][1].inner_addr == 0, "type 4 seeds of region 0 in visit order");
    check(out.pair_trunc[0][4] + out.pair_trunc[1][4] + out.sbuf_trunc[0][4] +
          out.sbuf_trunc[1][4] == 0, "no pair or seed-buffer truncation");

    // the pair stage of a type 8 triplet engine, with the region 0 stubs of the triplet test
    model = new(BUILD_DISPLACED);
    inner = model.seed_mem(0, 8, 1'b0);
    outer = model.seed_mem(0, 8, 1'b1);
    out = new();
    out.mem[inner].push_back(stored_stub(1000, 5000, 1000));
    out.mem[inner][0].primary = 1'b0;
    out.mem[inner].push_back(stored_stub(1000, 5000, 1000));
    out.mem[outer].push_back(stored_stub(1360, 5100, 1360));
    out.mem[6].push_back(stored_stub(1720, 5400, 1720));
    out.mem[6].push_back(stored_stub(1720, 5190, 1720));
    out.mem[6].push_back(stored_stub(1720, 5210, 1720));
    model.triplet_engine(0, 8, out);
    check(out.seeds3[0][8].size() == 2 && out.seeds[0][8].size() == 2 &&
          out.pair_trunc[0][8] == 0, "two triplet seeds");
    foreach (out.seeds3[0][8][index]) begin
      seed3_t seed;
      seed = out.seeds3[0][8][index];
      check(seed.inner_addr == 1 - index && seed.outer_addr == 0 && seed.third_addr == 1 &&
            seed.par == helix5(-3469, 19512, 4095, 2, 276), $sformatf(
            "triplet %0d on inner address %0d", index, 1 - index));
    end
  endtask

  // four upper-band copies take addresses 0 to 3 of region 1's l3 memory and four more are refused,
  // so the 47 pairs on the two own l3 stubs above them issue in cycles 1 to 47 and the 96 pairs
  // on the copies are truncated
  task automatic test_band_position();
    gct_model model;
    slot_in in;
    slot_out out;
    int unsigned cycles[$];
    stub_word_t stubs[$];
    int unsigned inner;
    int unsigned outer;

    model = new();
    model.set_const(1'b0, test_consts());
    in = new();
    in.threshold = 1;
    for (int unsigned cycle = 0; cycle < 8; cycle++) begin
      cycles.push_back(cycle);
      stubs.push_back(make_stub(2, 1000, 2, cycle, 0));
    end
    make_frame(in, 0, Tag, cycles, stubs, 40, 1'b0);

    // the second own l3 stub is 901 away from the last l4 stub, so it pairs with 23
    cycles = '{8, 9};
    stubs  = {};
    stubs.push_back(make_stub(2, 1000, 1, 15700, 0));
    stubs.push_back(make_stub(2, 1000, 1, 14929, 0));
    make_frame(in, 1, Tag, cycles, stubs, 40, 1'b0);
    cycles = {};
    stubs  = {};
    for (int unsigned cycle = 0; cycle < 24; cycle++) begin
      cycles.push_back(cycle);
      stubs.push_back(make_stub(3, 1360, 1, 15600 + 10 * cycle, 0));
    end
    make_frame(in, 2, Tag, cycles, stubs, 40, 1'b0);
    out = model.run_slot(in);

    check(out.mem[12].size() == 6 && out.budget_trunc[12] == 4 && out.mem[13].size() == 24,
          "region 1 l3 and l4");
    for (int unsigned address = 0; address < 6; address++) begin
      check(out.mem[12][address].primary == (address >= 4), $sformatf(
            "address %0d of region 1 l3", address));
    end
    check(out.pair_trunc[1][4] == 96, $sformatf("pair truncation %0d", out.pair_trunc[1][4]));
    check(out.seeds[1][4].size() == SeedsPerEngine && out.sbuf_trunc[1][4] == 31,
          $sformatf("47 issued pairs, seed-buffer truncation %0d", out.sbuf_trunc[1][4]));
    foreach (out.seeds[1][4][index]) begin
      check(out.seeds[1][4][index].inner_addr == 4 && out.seeds[1][4][index].outer_addr == index,
            $sformatf("seed %0d on the first own l3 stub", index));
    end

    // the pair stage of a type 8 triplet engine, two primary inner stubs above four upper-band
    // copies, so one pair on a copy issues in cycle 47
    model = new(BUILD_DISPLACED);
    inner = model.seed_mem(0, 8, 1'b0);
    outer = model.seed_mem(0, 8, 1'b1);
    out = new();
    for (int unsigned address = 0; address < 4; address++) begin
      out.mem[inner].push_back(stored_stub(1000, 16384 + address, 1000, 0, address));
      out.mem[inner][address].primary = 1'b0;
    end
    out.mem[inner].push_back(stored_stub(1000, 15700, 1000, 1, 8));
    out.mem[inner].push_back(stored_stub(1000, 15701, 1000, 1, 9));
    for (int unsigned index = 0; index < 23; index++) begin
      out.mem[outer].push_back(stored_stub(1360, 15700 + index, 1360, 2, index));
    end
    model.triplet_engine(0, 8, out);
    check(out.pair_trunc[0][8] == 91, $sformatf("138 triplet pairs, pair truncation %0d",
                                                out.pair_trunc[0][8]));

    out.mem[outer].push_back(stored_stub(1360, 15723, 1360, 2, 23));
    out.pair_trunc[0][8] = 0;
    model.triplet_engine(0, 8, out);
    check(out.pair_trunc[0][8] == 97, $sformatf("144 triplet pairs, pair truncation %0d",
                                                out.pair_trunc[0][8]));
  endtask

  // an own l3 stub of region 1 visited last in group 1 pairs with 16 own l4 stubs and an
  // upper-band l4 copy at address 0, so its pairs issue in cycles 32 to 47 with the copy as without
  // it, and the pair on the copy, visited in group 3, misses the deadline. A lower-band l4 copy at
  // address 1 takes no part.
  task automatic test_visit_own();
    gct_model model;
    slot_out out;
    slot_out alone;
    int unsigned inner;
    int unsigned outer;

    model = new();
    model.set_const(1'b0, test_consts());
    inner = model.seed_mem(1, 4, 1'b0);
    outer = model.seed_mem(1, 4, 1'b1);
    out = new();
    alone = new();
    for (int unsigned address = 0; address < 31; address++) begin
      out.mem[inner].push_back(stored_stub(1000, 5000 + address, 0, 0, address));
    end
    out.mem[inner].push_back(stored_stub(1000, 15700, 0, 1, 0));
    alone.mem[inner] = out.mem[inner];
    out.mem[outer].push_back(stored_stub(1360, 16400, 0, 2, 0));
    out.mem[outer][0].primary = 1'b0;
    out.mem[outer].push_back(stored_stub(1360, -10, 0, 2, 1));
    out.mem[outer][1].primary = 1'b0;
    for (int unsigned index = 0; index < 16; index++) begin
      out.mem[outer].push_back(stored_stub(1360, 15700 + index, 0, 3, index));
      alone.mem[outer].push_back(stored_stub(1360, 15700 + index, 0, 3, index));
    end
    model.seed_engine(1, 4, out);
    model.seed_engine(1, 4, alone);

    check(alone.pair_trunc[1][4] == 0 && alone.seeds[1][4].size() == 16,
          "16 own pairs issued by cycle 47 without the copies");
    check(out.pair_trunc[1][4] == 1 && out.sbuf_trunc[1][4] == 0 &&
          out.seeds[1][4].size() == 16, "the pair on the upper-band copy truncated in cycle 48");
    check(out.seeds[1][4][0].par == helix(0, 62800, 0, 0) &&
          out.seeds[1][4][1].par == helix(-46, 62788, 0, 0), "first two own seeds");
    foreach (out.seeds[1][4][index]) begin
      check(out.seeds[1][4][index].inner_addr == 31 &&
            out.seeds[1][4][index].outer_addr == index + 2 &&
            out.seeds[1][4][index].par == alone.seeds[1][4][index].par, $sformatf(
            "own seed %0d keeps its position", index));
    end
  endtask

  // 28 own l3 stubs and 4 upper-band copies at addresses 7, 15, 23 and 31 of region 1, and one
  // upper-band l4 copy. The own stubs take visits 0 to 27 without a pair, the copies visits 28 to
  // 31, and the own stubs at addresses 1, 2, 5, 6 to 29, 30 that pair with the l4 copy visits 32
  // to 47, the last in cycle 48.
  task automatic test_visit_groups();
    gct_model model;
    slot_out out;
    int unsigned inner;
    int unsigned outer;
    int unsigned expected[$];

    model = new();
    model.set_const(1'b0, test_consts());
    inner = model.seed_mem(1, 4, 1'b0);
    outer = model.seed_mem(1, 4, 1'b1);
    out = new();
    for (int unsigned address = 0; address < MemDepth; address++) begin
      bit copy;
      int phi;
      copy = address % 8 == 7;
      if (copy) phi = 16384 + int'(address);
      else if (address % 4 == 1 || address % 4 == 2) phi = 15600 + int'(address);
      else phi = 5000 + int'(address);
      out.mem[inner].push_back(stored_stub(1000, phi, 0, 0, address));
      out.mem[inner][address].primary = !copy;
    end
    out.mem[outer].push_back(stored_stub(1360, 16400, 0, 1, 0));
    out.mem[outer][0].primary = 1'b0;
    model.seed_engine(1, 4, out);

    expected = '{7, 15, 23, 31, 1, 2, 5, 6, 9, 10, 13, 14, 17, 18, 21, 22};
    check(out.pair_trunc[1][4] == 1 && out.sbuf_trunc[1][4] == 3 &&
          out.seeds[1][4].size() == 16,
          "20 pairs, the own stub at address 30 truncated and three beyond the seed buffer");
    check(out.seeds[1][4][0].par == helix(-410, 65463, 0, 0) &&
          out.seeds[1][4][4].par == helix(-36364, 53526, 0, 0),
          "seeds of the copy at address 7 and of address 1");
    foreach (expected[index]) begin
      check(out.seeds[1][4][index].inner_addr == expected[index] &&
            out.seeds[1][4][index].outer_addr == 0, $sformatf(
            "seed %0d on inner address %0d", index, expected[index]));
    end
  endtask

  // the type 8 pair of test_triplet, whose window centre 20800 takes l5 stubs at 5190 and 5210
  task automatic test_triplet_primary();
    gct_model model;
    slot_out out;
    int unsigned inner;
    int unsigned outer;
    int unsigned third;

    model = new(BUILD_DISPLACED);
    inner = model.seed_mem(0, 8, 1'b0);
    outer = model.seed_mem(0, 8, 1'b1);
    third = mem_of_layer(LayerW'(4), 1'b0);

    // a pair of two primary copies and an upper-band copy alone in the window, a late triplet
    out = new();
    out.mem[inner].push_back(stored_stub(1000, 5000, 1000));
    out.mem[outer].push_back(stored_stub(1360, 5100, 1360));
    out.mem[third].push_back(stored_stub(1720, 5400, 1720));
    out.mem[third].push_back(stored_stub(1720, 5190, 1720));
    out.mem[third][1].primary = 1'b0;
    model.triplet_engine(0, 8, out);
    check(out.seeds3[0][8].size() == 1 && out.seeds3[0][8][0].third_addr == 1 &&
          out.seeds3[0][8][0].par == helix5(-3469, 19512, 4095, 2, 276) &&
          out.pair_trunc[0][8] == 0 && out.sbuf_trunc[0][8] == 0,
          "a primary pair takes the upper-band copy when no primary stub is in the window");

    // a primary stub at 5210 ties with the copy and confirms the pair, e3 = 40
    out.mem[third].push_back(stored_stub(1720, 5210, 1720));
    out.seeds[0][8] = {};
    out.seeds3[0][8] = {};
    model.triplet_engine(0, 8, out);
    check(out.seeds3[0][8].size() == 1 && out.seeds3[0][8][0].third_addr == 2 &&
          out.seeds3[0][8][0].par == helix5(-5640, 18261, 4095, 2, -277),
          "the primary stub of the tie confirms a primary pair");

    // a pair on an inner copy takes the copy at the lower address of the tie
    out = new();
    out.mem[inner].push_back(stored_stub(1000, 5000, 1000));
    out.mem[inner][0].primary = 1'b0;
    out.mem[outer].push_back(stored_stub(1360, 5100, 1360));
    out.mem[third].push_back(stored_stub(1720, 5400, 1720));
    out.mem[third].push_back(stored_stub(1720, 5190, 1720));
    out.mem[third][1].primary = 1'b0;
    out.mem[third].push_back(stored_stub(1720, 5210, 1720));
    model.triplet_engine(0, 8, out);
    check(out.seeds3[0][8].size() == 1 && out.seeds3[0][8][0].third_addr == 1 &&
          out.seeds3[0][8][0].par == helix5(-3469, 19512, 4095, 2, 276),
          "a pair with a copy takes every third stub");

    // a pair whose window lies at the lower edge, where only lower-band copies can be
    out = new();
    out.mem[inner].push_back(stored_stub(1000, 100, 1000));
    out.mem[outer].push_back(stored_stub(1360, 50, 1360));
    out.mem[third].push_back(stored_stub(1720, -5, 1720));
    out.mem[third][0].primary = 1'b0;
    model.triplet_engine(0, 8, out);
    check(out.seeds3[0][8].size() == 0 && out.sbuf_trunc[0][8] == 0,
          "a lower-band third copy confirms no pair");
    out.mem[third][0].primary = 1'b1;
    model.triplet_engine(0, 8, out);
    check(out.seeds3[0][8].size() == 1 && out.seeds3[0][8][0].third_addr == 0,
          "the same stub as a primary copy confirms it");
  endtask

  // seven primary pairs 1500 phi units apart, pairs 1 and 6 with a primary third stub and the
  // others with an upper-band copy alone, so the late triplets of pairs 0, 2, 3 and 4 follow
  // pairs 1 and 6 and that of pair 5 is truncated
  task automatic test_late_triplets();
    gct_model model;
    slot_out out;
    int unsigned inner;
    int unsigned outer;
    int unsigned third;
    int unsigned expected[6] = '{1, 6, 0, 2, 3, 4};

    model = new(BUILD_DISPLACED);
    inner = model.seed_mem(0, 8, 1'b0);
    outer = model.seed_mem(0, 8, 1'b1);
    third = mem_of_layer(LayerW'(4), 1'b0);
    out = new();
    for (int unsigned index = 0; index < 7; index++) begin
      int shift;
      bit normal;
      shift = 1500 * int'(index);
      normal = index == 1 || index == 6;
      out.mem[inner].push_back(stored_stub(1000, 5000 + shift, 1000, 0, index));
      out.mem[outer].push_back(stored_stub(1360, 5100 + shift, 1360, 1, index));
      out.mem[third].push_back(stored_stub(1720, (normal ? 5210 : 5190) + shift, 1720, 2, index));
      out.mem[third][index].primary = normal;
    end
    model.triplet_engine(0, 8, out);

    check(out.pair_trunc[0][8] == 0 && out.sbuf_trunc[0][8] == 1 &&
          out.seeds3[0][8].size() == 6 && out.seeds[0][8].size() == 6,
          "six triplets stored and the fifth late one truncated");
    foreach (expected[index]) begin
      check(out.seeds3[0][8][index].inner_addr == expected[index] &&
            out.seeds3[0][8][index].third_addr == expected[index] &&
            out.seeds[0][8][index].inner_addr == expected[index],
            $sformatf("seed %0d on pair %0d", index, expected[index]));
    end
  endtask

  function automatic helix_t helix(int rinv, int phi0, int tanl, int z0);
    helix_t par;
    par.rinv = ParW'(rinv);
    par.phi0 = ParW'(phi0);
    par.tanl = ParW'(tanl);
    par.z0 = ParW'(z0);
    return par;
  endfunction

  function automatic cid_t cid(int unsigned region, int unsigned stype, int unsigned index);
    return '{region: RegionW'(region), stype: TypeW'(stype), index: SeedIdxW'(index)};
  endfunction

  function automatic int unsigned valid_slots(slot_out out, int unsigned region);
    int unsigned count;
    count = 0;
    foreach (out.lane[region][slot]) if (out.lane[region][slot].valid) count++;
    return count;
  endfunction

  // one chain in the plus half of region 0, seeded by types 1, 3 and 4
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
    fitted_t first;
    fitted_t second;
    fitted_t kept;
    bit second_loses;
    int unsigned order[$];
    int unsigned cand_types[5] = '{1, 3, 3, 4, 4};
    int unsigned cand_index[5] = '{0, 0, 1, 0, 1};
    readout_counts_t counts;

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

    // l2 plus with each l3 stub, and each l3 stub with l4
    check(out.seeds[0][2].size() == 0 && out.seeds[0][3].size() == 2, "two seeds of type 3");
    check(out.seeds[0][3][0].par == helix(-6611, 19254, 7203, -68), "first type 3 seed");
    check(out.seeds[0][3][1].par == helix(-6498, 19273, 7203, -68) &&
          out.seeds[0][3][1].inner_addr == 0 && out.seeds[0][3][1].outer_addr == 1,
          "second type 3 seed");
    check(out.seeds[0][4].size() == 2, "two seeds of type 4");
    check(out.seeds[0][4][0].par == helix(-6509, 19278, 7213, -87), "first type 4 seed");
    check(out.seeds[0][4][1].par == helix(-6600, 19248, 7213, -87) &&
          out.seeds[0][4][1].inner_addr == 1 && out.seeds[0][4][1].outer_addr == 0,
          "second type 4 seed");
    check(out.seeds[0][5].size() + out.seeds[0][6].size() + out.seeds[0][7].size() == 0,
          "no seed of types 5 to 7");

    order = '{1, 3, 4};
    check(out.grants == order, "one pass to each of requesters 1, 3 and 4");
    check(out.type_grants[1] == 1 && out.type_grants[3] == 1 && out.type_grants[4] == 1 &&
          out.type_grants.sum() == 3, "grants per seed type");
    check(model.grant_counter[1] == 1 && model.grant_counter[3] == 1 &&
          model.grant_counter[4] == 1 && model.grant_counter[0] == 0,
          "grant counters after the event");

    check(out.cands[0].size() == 5, "five candidates");
    foreach (cand_types[index]) begin
      check(out.cands[0][index].cid == cid(0, cand_types[index], cand_index[index]) &&
            out.cands[0][index].hit == 6'b001111,
            $sformatf("candidate %0d in canonical order", index));
    end
    cand = out.cands[0][0];
    check(cand.stub[2].phi == 5217 && cand.stub[2].origin == origin_of(0, 4),
          "l3 tie goes to the lower address");
    check(cand.stub[3].origin == origin_of(0, 6), "l4 match");
    check(cand.stub[0].origin == origin_of(0, 1) && cand.stub[1].origin == origin_of(0, 2),
          "own stubs captured");
    check(out.cands[0][2].stub[0].origin == origin_of(0, 1) &&
          out.cands[0][2].stub[2].origin == origin_of(0, 5), "type 3 projection into l1 plus");
    check(out.cands[0][4].stub[1].origin == origin_of(0, 2) &&
          out.cands[0][4].stub[0].origin == origin_of(0, 1), "type 4 projections into l1 and l2");

    // the first type 3 and both type 4 candidates repeat an admitted one
    check(out.merges[0] == 3 && out.guests[0] == 0, "three merges");
    check(out.lane[0][3].valid && out.lane[0][3].cid == cid(0, 1, 0), "type 1 in its first slot");
    check(out.lane[0][7].valid && out.lane[0][7].cid == cid(0, 3, 1), "type 3 in its first slot");
    check(valid_slots(out, 0) == 2, "two threads");

    // l1, l2 and l4 are shared, so the higher chi-square goes
    first = out.fitted[0][3];
    second = out.fitted[0][7];
    check(first.valid && second.valid && model.shared_stubs(first, second) == 3,
          "fitted tracks share three stubs");
    second_loses = first.chi2 <= second.chi2;
    kept = second_loses ? first : second;
    check(out.removed[0][7] == second_loses && out.removed[0][3] == !second_loses &&
          out.dup_removed[0] == 1, $sformatf(
          "duplicate of chi-square %0d and %0d removed", first.chi2, second.chi2));

    check(out.words.size() == 2, "header and one track");
    header = out.words[0];
    check(header.count == 1, "track count");
    word = out.words[1];
    check(word.cid == kept.cid && word.hit == 6'b001111 && word.d0 == 0 && word.spare == 0,
          "track word fields");
    check(word.chi2 == kept.chi2 && word.rinv == kept.par.rinv, "track word carries the fit");
    counts = {out.record[1], out.record[2], out.record[3]};
    check(counts.merge == 3 && counts.dup_removed == 1 && counts.guest == 0, "record counts");
  endtask

  // one chain through all six layers in the minus half of region 4
  task automatic test_minus_half();
    gct_model model;
    slot_in in;
    slot_out out;
    int unsigned radius[NumLayers] = '{460, 710, 1000, 1360, 1720, 2160};
    int unsigned local_phi[NumLayers] = '{6084, 6130, 6183, 6249, 6315, 6396};
    int z[NumLayers] = '{-674, -1040, -1465, -1992, -2520, -3164};
    int unsigned types[6] = '{0, 2, 4, 5, 6, 7};
    helix_t expected[6];
    int unsigned order[$];

    model = new();
    model.set_const(1'b0, test_consts());
    in = new();
    in.threshold = 1;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      int unsigned cycles[$];
      stub_word_t stubs[$];
      cycles = '{2 * layer + 1};
      stubs.push_back(make_stub(layer, radius[layer], 4, local_phi[layer], z[layer]));
      make_frame(in, layer, Tag, cycles, stubs, 20, 1'b0);
    end

    out = model.run_slot(in);
    check(out.mem[32].size() == 1 && out.mem[34].size() == 1 && out.mem[33].size() == 0 &&
          out.mem[35].size() == 0, "l1 and l2 in the minus half only");

    expected[0] = helix(-3015, 23997, -5997, -4);
    expected[1] = helix(-2995, 24000, -6003, 5);
    expected[2] = helix(-3004, 23998, -5997, -7);
    expected[3] = helix(-3004, 23998, -6008, 23);
    expected[4] = helix(-3017, 23993, -5996, -17);
    expected[5] = helix(-3011, 23996, -6001, 5);
    check(out.seeds[4][1].size() == 0 && out.seeds[4][3].size() == 0, "no seed in the plus half");
    foreach (types[index]) begin
      check(out.seeds[4][types[index]].size() == 1 &&
            out.seeds[4][types[index]][0].par == expected[index],
            $sformatf("seed of type %0d", types[index]));
    end

    order = '{32, 34, 36, 37, 38, 39};
    check(out.grants == order, "one pass to each requester of region 4 with a seed");
    check(out.cands[4].size() == 6, "six candidates");
    foreach (out.cands[4][index]) begin
      cand_t cand;
      cand = out.cands[4][index];
      check(cand.cid == cid(4, types[index], 0) && cand.hit == 6'b111111,
            $sformatf("candidate of type %0d hits every layer", types[index]));
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        check(cand.stub[layer].origin == origin_of(layer, 2 * layer + 1),
              $sformatf("type %0d stub of layer %0d", types[index], layer));
      end
    end
    check(out.merges[4] == 5 && out.guests[4] == 0, "five merges");
    check(out.lane[4][0].cid == cid(4, 0, 0) && valid_slots(out, 4) == 1, "type 0 admitted");
    check(out.sent.size() == 1 && out.sent[0].hit == 6'b111111, "one track sent");
  endtask

  function automatic slot_in boundary_slot(bit flood);
    slot_in in;
    int unsigned radius[NumLayers] = '{460, 710, 1000, 1360, 1720, 2160};
    int unsigned local_phi[NumLayers] = '{16300, 61, 229, 437, 646, 900};
    int z[NumLayers] = '{337, 520, 732, 996, 1260, 1582};

    in = new();
    in.threshold = 1;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      int unsigned cycles[$];
      stub_word_t stubs[$];
      cycles = '{10};
      stubs.push_back(make_stub(layer, radius[layer], layer == 0 ? 2 : 3, local_phi[layer],
                                z[layer]));
      make_frame(in, layer, Tag, cycles, stubs, 20, 1'b0);
    end

    // 32 l1 stubs of region 3 ahead of the chain fill its l1 plus memory
    if (flood) begin
      for (int unsigned link = 8; link < 12; link++) begin
        int unsigned cycles[$];
        stub_word_t stubs[$];
        for (int unsigned cycle = 0; cycle < 8; cycle++) begin
          cycles.push_back(cycle);
          stubs.push_back(make_stub(0, 460, 3, 8000 + 10 * (link - 8 + 4 * cycle), 400));
        end
        make_frame(in, link, Tag, cycles, stubs, 20, 1'b0);
      end
    end
    return in;
  endfunction

  // the better track by hit layers, then chi-square, then canonical id
  function automatic bit better(fitted_t b, fitted_t a);
    if ($countones(b.hit) != $countones(a.hit)) return $countones(b.hit) > $countones(a.hit);
    if (b.chi2 != a.chi2) return b.chi2 < a.chi2;
    return {b.cid.region, b.cid.stype, b.cid.index} < {a.cid.region, a.cid.stype, a.cid.index};
  endfunction

  // the valid fitted track of a region with one thread in use
  function automatic fitted_t only_track(slot_out out, int unsigned region);
    fitted_t track;
    track = '0;
    foreach (out.fitted[region][slot]) begin
      if (out.fitted[region][slot].valid) track = out.fitted[region][slot];
    end
    return track;
  endfunction

  // a chain from region 2 into region 3, its l1 stub in region 3's edge band
  task automatic test_boundary();
    gct_model model;
    slot_out out;
    fitted_t lower;
    fitted_t upper;
    int unsigned shares[NumSeedTypes] = '{0, 1, 0, 2, 2, 2, 2, 2};

    model = new();
    model.set_const(1'b0, test_consts());

    // both regions hold a primary stub of the chain and fit it, and the better fit stays
    out = model.run_slot(boundary_slot(1'b0));
    check(out.guests[2] == 0 && out.guests[3] == 0, "no guest on either side");
    check(valid_slots(out, 2) == 1 && valid_slots(out, 3) == 1, "both regions fit the chain");
    lower = only_track(out, 2);
    upper = only_track(out, 3);
    check(lower.hit == 6'b111111 && upper.hit == 6'b111111, "six layers in both fits");
    check(model.shared_stubs(lower, upper) == 6, "the two fits share six stubs");
    check(out.dup_removed[2] + out.dup_removed[3] == 1, "one fit removed");
    check(out.sent.size() == 1 && out.sent[0].hit == 6'b111111 &&
          out.sent[0].cid == (better(lower, upper) ? lower.cid : upper.cid),
          "quiet boundary sent once, by the better fit");

    // the flood truncates region 3's copy of l1, so region 2's six layers win
    out = model.run_slot(boundary_slot(1'b1));
    check(out.mem[25].size() == MemDepth && out.budget_trunc[25] == 1,
          "l1 copy of region 3 refused");
    check(out.mem[17].size() == 1 && out.mem[17][0].primary && out.mem[19].size() == 1 &&
          !out.mem[19][0].primary, "region 2 holds l1 and a copy of l2");
    check(out.seeds[2][1].size() == 1 && out.seeds[2][1][0].par == helix(-9503, 64132, 2998, 3),
          "type 1 seed of region 2");
    check(out.seeds[3][1].size() == 0 && out.seeds[3][3].size() == 1 &&
          out.seeds[3][3][0].par == helix(-9492, -1402, 2994, 9), "type 3 seed of region 3");
    foreach (shares[stype]) begin
      check(out.type_grants[stype] == shares[stype], $sformatf("grants of type %0d", stype));
    end
    check(out.cands[3].size() == 5 && out.guests[3] == 0, "five region 3 candidates, no guest");
    foreach (out.cands[3][index]) begin
      check(out.cands[3][index].hit == 6'b111110,
            $sformatf("region 3 candidate %0d without l1", index));
    end
    check(out.lane[2][3].cid == cid(2, 1, 0) && out.lane[2][3].hit == 6'b111111, "region 2 thread");
    check(out.dup_removed[2] == 0 && out.dup_removed[3] == 1, "region 3's five layers removed");
    check(out.sent.size() == 1 && out.sent[0].cid == cid(2, 1, 0), "flooded boundary sent once");
  endtask

  // the chain of boundary_slot without its l1 stub, so region 2 holds copies of the other five
  // alone. With refuse, five l6 stubs of region 2 far from the chain arrive in one cycle.
  function automatic slot_in copies_slot(bit refuse);
    slot_in in;
    int unsigned radius[NumLayers] = '{460, 710, 1000, 1360, 1720, 2160};
    int unsigned local_phi[NumLayers] = '{16300, 61, 229, 437, 646, 900};
    int z[NumLayers] = '{337, 520, 732, 996, 1260, 1582};

    in = new();
    in.threshold = 1;
    for (int unsigned layer = 1; layer < NumLayers; layer++) begin
      int unsigned cycles[$];
      stub_word_t stubs[$];
      cycles = '{10};
      stubs.push_back(make_stub(layer, radius[layer], 3, local_phi[layer], z[layer]));
      make_frame(in, layer, Tag, cycles, stubs, 20, 1'b0);
    end
    if (refuse) begin
      for (int unsigned link = 8; link < 13; link++) begin
        int unsigned cycles[$];
        stub_word_t stubs[$];
        cycles = '{3};
        stubs.push_back(make_stub(5, 2160, 2, 8000 + 100 * (link - 8), 0));
        make_frame(in, link, Tag, cycles, stubs, 20, 1'b0);
      end
    end
    return in;
  endfunction

  // region 2 holds copies of the chain alone, so region 3 sends it, with or without a refused copy
  // elsewhere in region 2
  task automatic test_boundary_copies();
    gct_model model;
    slot_out out;

    model = new();
    model.set_const(1'b0, test_consts());

    for (int refuse = 0; refuse < 2; refuse++) begin
      string what;
      what = refuse ? "with a refused l6 stub" : "quiet";
      out = model.run_slot(copies_slot(refuse));
      check(out.port_trunc[23] == refuse && out.budget_trunc.sum() == 0,
            $sformatf("%s, refused copies", what));
      check(out.mem[16].size() + out.mem[17].size() == 0 && out.mem[19].size() == 1 &&
            !out.mem[19][0].primary, "region 2 holds a copy of l2 and no l1 stub");
      check(out.cands[2].size() > 0 && out.guests[2] == out.cands[2].size() &&
            valid_slots(out, 2) == 0, $sformatf("%s, region 2's candidates are guests", what));
      foreach (out.cands[2][index]) begin
        check(!model.has_primary(out.cands[2][index]),
              $sformatf("region 2 candidate %0d of copies alone", index));
      end
      check(out.guests[3] == 0 && out.lane[3][7].cid == cid(3, 3, 0) && valid_slots(out, 3) == 1,
            $sformatf("%s, type 3 of region 3 fits the chain", what));
      check(out.sent.size() == 1 && out.sent[0].cid == cid(3, 3, 0) &&
            out.sent[0].hit == 6'b111110, $sformatf("%s, the chain without l1 sent once", what));
    end
  endtask

  function automatic void add_cand(slot_out out, cand_t cand);
    out.cands[1].push_back(cand);
  endfunction

  function automatic cand_t guest_cand(int unsigned stype, int unsigned index,
                                       bit [NumLayers-1:0] hit, bit [NumLayers-1:0] primary);
    cand_t cand;
    cand = '0;
    cand.valid = 1'b1;
    cand.cid = cid(1, stype, index);
    cand.hit = hit;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      if (!hit[layer]) continue;
      cand.stub[layer].origin = origin_of(stype, 10 * index + layer);
      cand.stub[layer].primary = primary[layer];
    end
    return cand;
  endfunction

  // a candidate is a guest when none of its hit layers holds a primary copy, wherever its l1
  // stub or its projection into l1 lies
  task automatic test_guest_rule();
    gct_model model;
    slot_out out;
    cand_t cand;

    model = new();
    model.set_const(1'b0, test_consts());

    out = new();
    add_cand(out, guest_cand(0, 0, 6'b001111, 6'b001111));
    add_cand(out, guest_cand(1, 0, 6'b011011, 6'b011010));
    add_cand(out, guest_cand(2, 0, 6'b011110, 6'b000000));
    add_cand(out, guest_cand(3, 0, 6'b111110, 6'b100000));
    add_cand(out, guest_cand(4, 0, 6'b001101, 6'b000000));
    add_cand(out, guest_cand(5, 0, 6'b111101, 6'b111100));
    cand = guest_cand(6, 1, 6'b110110, 6'b000000);
    cand.stub[3].primary = 1'b1;
    add_cand(out, cand);
    add_cand(out, guest_cand(7, 1, 6'b110110, 6'b000010));
    model.admit(1, out);

    check(out.guests[1] == 3 && out.merges[1] == 0, "three guests");
    check(out.lane[1][0].cid == cid(1, 0, 0), "primary copies alone admitted");
    check(out.lane[1][3].cid == cid(1, 1, 0), "l1 copy with primary copies above it admitted");
    check(!out.lane[1][6].valid, "copies alone are a guest");
    check(out.lane[1][7].cid == cid(1, 3, 0), "one primary copy in l6 is enough");
    check(!out.lane[1][8].valid, "copies alone with an l1 copy are a guest");
    check(out.lane[1][9].cid == cid(1, 5, 0), "l1 copy with own l3 to l6 admitted");
    check(!out.lane[1][10].valid, "a primary copy in a layer without a hit does not count");
    check(out.lane[1][11].cid == cid(1, 7, 1), "one primary copy in l2 is enough");
    check(valid_slots(out, 1) == 5, "five threads");
  endtask

  // merges into admitted candidates only, and quotas per seed type
  task automatic test_merge_rule();
    gct_model model;
    slot_out out;
    cand_t first;
    cand_t copy;

    model = new();
    model.set_const(1'b0, test_consts());

    out = new();
    first = guest_cand(0, 0, 6'b001111, 6'b000001);
    add_cand(out, first);
    copy = first;
    copy.cid = cid(1, 0, 1);
    add_cand(out, copy);
    copy.cid = cid(1, 1, 0);
    add_cand(out, copy);
    copy.hit[3] = 1'b0;
    copy.cid = cid(1, 1, 1);
    add_cand(out, copy);
    add_cand(out, guest_cand(2, 0, 6'b000111, 6'b000111));
    copy = guest_cand(2, 0, 6'b000111, 6'b000111);
    copy.cid = cid(1, 2, 1);
    copy.stub[2].origin = origin_of(9, 9);
    add_cand(out, copy);
    copy.cid = cid(1, 3, 0);
    add_cand(out, copy);
    model.admit(1, out);

    check(out.merges[1] == 2 && out.guests[1] == 0, "two merges");
    check(out.lane[1][0].cid == cid(1, 0, 0) && !out.lane[1][1].valid,
          "the twin of the same type merged");
    check(out.lane[1][3].cid == cid(1, 1, 1) && !out.lane[1][4].valid,
          "the twin of another type merged, a different hit mask admitted");
    check(out.lane[1][6].cid == cid(1, 2, 0) && out.fit_trunc[1][2] == 1,
          "quota of type 2 truncates a candidate with another stub");
    check(out.lane[1][7].cid == cid(1, 3, 0),
          "the twin of a truncated candidate is no merge and takes its own quota");
    check(valid_slots(out, 1) == 4, "four threads");
  endtask

  // tracks of neighbouring regions compared as tracks of one region
  task automatic test_region_duplicates();
    gct_model model;
    slot_out out;
    fitted_t home;
    fitted_t neighbor;

    model = new();
    model.set_const(1'b0, test_consts());

    out = new();
    out.fitted[6][4] = make_track(6, 2, 0, 30, 90, 6'b001110, 70);
    out.fitted[6][8] = make_track(6, 5, 0, 31, 90, 6'b011100, 70);
    model.remove_duplicates(out);
    check(!out.removed[6][4] && out.removed[6][8] && out.dup_removed[6] == 1,
          "type 2 track removes the type 5 track of its region on the lower id");

    // more hit layers win over a smaller chi-square
    out = new();
    home = make_track(2, 1, 0, -100, 500, 6'b111111, 60);
    neighbor = make_track(3, 3, 0, -99, 100, 6'b111110, 60);
    out.fitted[2][3] = home;
    out.fitted[3][7] = neighbor;
    check(model.shared_stubs(home, neighbor) == 5, "five shared stubs");
    model.remove_duplicates(out);
    check(!out.removed[2][3] && out.removed[3][7] && out.dup_removed[3] == 1 &&
          out.dup_removed[2] == 0, "six layers of region 2 remove five of region 3");
    model.rank(out);
    check(out.sent.size() == 1 && out.sent[0].cid == cid(2, 1, 0), "one track sent");

    // as many layers, the smaller chi-square of the higher region
    out = new();
    neighbor.hit = 6'b111111;
    neighbor.origin[0] = home.origin[0];
    out.fitted[2][3] = home;
    out.fitted[3][7] = neighbor;
    model.remove_duplicates(out);
    check(out.removed[2][3] && !out.removed[3][7] && out.dup_removed[2] == 1 &&
          out.dup_removed[3] == 0, "smaller chi-square of region 3 stays");

    // both equal, the smaller canonical id, across the wrap from region 7 to region 0
    out = new();
    home = make_track(7, 0, 0, 10, 80, 6'b011110, 5);
    neighbor = make_track(0, 6, 3, 10, 80, 6'b111100, 5);
    out.fitted[7][0] = home;
    out.fitted[0][9] = neighbor;
    model.remove_duplicates(out);
    check(out.removed[7][0] && !out.removed[0][9] && out.dup_removed[7] == 1 &&
          out.dup_removed[0] == 0, "region 0 stays over region 7 on the id");

    // regions two apart never compare
    out = new();
    out.fitted[2][0] = make_track(2, 0, 0, 10, 80, 6'b111111, 20);
    out.fitted[4][0] = make_track(4, 0, 0, 10, 90, 6'b111110, 20);
    model.remove_duplicates(out);
    check(!out.removed[2][0] && !out.removed[4][0] && out.dup_removed.sum() == 0,
          "regions 2 and 4 both stay");

    // a removed track still removes a worse one, here across two region boundaries
    out = new();
    out.fitted[1][0] = make_track(1, 0, 0, 10, 300, 6'b000111, 40);
    out.fitted[2][0] = make_track(2, 0, 0, 10, 200, 6'b001110, 40);
    out.fitted[3][0] = make_track(3, 0, 0, 10, 100, 6'b011100, 40);
    model.remove_duplicates(out);
    check(out.removed[1][0] && out.removed[2][0] && !out.removed[3][0],
          "region 2 removed by region 3 and still removes region 1");
    check(out.dup_removed[1] == 1 && out.dup_removed[2] == 1 && out.dup_removed[3] == 0,
          "removed tracks counted in their own region");
  endtask

  // one event of placed stubs at the default radii, every link framed with its trailer in the
  // cycle after its last stub
  function automatic slot_in placed_slot(gct_model model, int unsigned layers[$], int phis[$],
                                         int zs[$], int unsigned links[$],
                                         int unsigned cycles[$]);
    slot_in in;
    in = new();
    in.threshold = 1;
    for (int unsigned link = 0; link < NumLinks; link++) begin
      int unsigned link_cycles[$];
      stub_word_t stubs[$];
      foreach (links[index]) begin
        if (links[index] != link) continue;
        link_cycles.push_back(cycles[index]);
        stubs.push_back(make_stub(layers[index], model.bank[model.active].radius[layers[index]],
                                  phis[index] / RegionPhiSpan, phis[index] % RegionPhiSpan,
                                  zs[index]));
      end
      make_frame(in, link, Tag, link_cycles, stubs,
                 link_cycles.size() > 0 ? link_cycles[$] + 1 : 1, 1'b0);
    end
    return in;
  endfunction

  // the track words that share at least two stubs with a track, which must be exactly one
  function automatic int sent_once(slot_out out, int unsigned links[$], int unsigned cycles[$],
                                   int unsigned first, int unsigned count);
    int found;
    found = -1;
    foreach (out.sent[index]) begin
      int unsigned shared;
      shared = 0;
      for (int unsigned stub = first; stub < first + count; stub++) begin
        for (int unsigned layer = 0; layer < NumLayers; layer++) begin
          if (out.sent[index].hit[layer] &&
              out.sent[index].origin[layer] == origin_of(links[stub], cycles[stub]))
            shared++;
        end
      end
      if (shared < 2) continue;
      if (found >= 0) return -2;
      found = index;
    end
    return found;
  endfunction

  // track words of the regions other than 0 and 1, as one string
  function automatic string other_words(slot_out out);
    string text;
    text = "";
    foreach (out.sent[index]) begin
      if (out.sent[index].cid.region inside {0, 1}) continue;
      text = {text, $sformatf(" %032h", out.words[index+1])};
    end
    return text;
  endfunction

  // a track without an l1 stub whose l2 stub lies in region 0 and the others in region 7's upper
  // edge band, sent once with and without a flood of region 1's lower edge band in l3 or l1
  task automatic test_far_edge_flood(build_e build);
    gct_model model;
    slot_out plain;
    slot_out flooded;
    int unsigned layers[$];
    int phis[$];
    int zs[$];
    int unsigned links[$];
    int unsigned cycles[$];
    string name;

    for (int unsigned variant = 0; variant < 3; variant++) begin
      int unsigned track_phi[5] = '{39, 130978, 130812, 130647, 130444};
      int track_z[5] = '{-4225, -5818, -7796, -9774, -12193};
      int unsigned track_cycle;
      int plain_index;
      int flooded_index;

      name = $sformatf("%s build, variant %0d", build.name(), variant);
      layers = {};
      phis = {};
      zs = {};
      links = {};
      cycles = {};

      // the track, moved down by 100 phi units in variant 2, its l3 stub first in variant 0
      track_cycle = variant == 2 ? 4 : 2;
      for (int unsigned stub = 0; stub < 5; stub++) begin
        layers.push_back(stub + 1);
        phis.push_back(variant == 2 ? (int'(track_phi[stub]) + 131072 - 100) % 131072 :
                       track_phi[stub]);
        zs.push_back(track_z[stub]);
        links.push_back(stub + 3);
        cycles.push_back(variant == 0 && stub == 1 ? 0 : track_cycle);
      end
      if (variant == 0) begin
        for (int unsigned stub = 0; stub < 3; stub++) begin
          layers.push_back(1);
          phis.push_back(16300 + 20 * stub);
          zs.push_back(-710);
          links.push_back(stub);
          cycles.push_back(0);
        end
      end

      model = new(build);
      plain = model.run_slot(placed_slot(model, layers, phis, zs, links, cycles));

      // 128 stubs of region 1's lower edge band, in l1 for variant 2 and l3 otherwise
      for (int unsigned stub = 0; stub < 128; stub++) begin
        int z;
        layers.push_back(variant == 2 ? 0 : 2);
        phis.push_back(16384 + (7 * stub) % 60);
        if (variant == 2) z = (200 + (13 * stub) % 8801) * (stub % 2 ? -1 : 1);
        else z = -1100 + (13 * stub) % 201;
        zs.push_back(z);
        links.push_back(8 + stub % 16);
        cycles.push_back(stub / 16);
      end
      model = new(build);
      flooded = model.run_slot(placed_slot(model, layers, phis, zs, links, cycles));

      plain_index = sent_once(plain, links, cycles, 0, 5);
      flooded_index = sent_once(flooded, links, cycles, 0, 5);
      check(plain_index >= 0, $sformatf("%s, the track sent once", name));
      check(flooded_index >= 0, $sformatf("%s, the track sent once beside the flood", name));
      check(plain.words[plain_index+1] == flooded.words[flooded_index+1],
            $sformatf("%s, the flood changes no bit of the track word", name));
      check(other_words(plain) == other_words(flooded),
            $sformatf("%s, the words of regions 2 to 7 kept", name));
    end
  endtask

  // tracks that cross a region edge, sent once
  task automatic test_edge_tracks();
    gct_model model;
    slot_out out;
    int unsigned layers[$] = '{0, 1, 2, 3, 4, 5};
    int zs[$];
    int phis[$];
    int unsigned links[$] = '{0, 1, 2, 3, 4, 5};
    int unsigned cycles[$] = '{2, 2, 2, 2, 2, 2};

    // l2 to l6 in region 0 and region 7 with an l4 stub refused in region 0
    for (int choice = 0; choice < 2; choice++) begin
      build_e build;
      int unsigned case_layers[$] = '{1, 2, 3, 4, 5, 3, 3, 3, 3, 3};
      int case_phis[$] = '{131011, 130878, 130712, 130547, 130344, 8000, 8100, 8200, 8300, 8400};
      int case_zs[$] = '{-4225, -5818, -7796, -9774, -12193, 0, 0, 0, 0, 0};
      int unsigned case_links[$] = '{3, 4, 5, 6, 7, 19, 20, 21, 22, 23};
      int unsigned case_cycles[$] = '{4, 4, 4, 4, 4, 10, 10, 10, 10, 10};
      build = choice ? BUILD_DISPLACED : BUILD_PROMPT;
      model = new(build);
      out = model.run_slot(placed_slot(model, case_layers, case_phis, case_zs, case_links,
                                       case_cycles));
      check(out.port_trunc[5] == 1, $sformatf("%s build, one l4 stub refused", build.name()));
      check(sent_once(out, case_links, case_cycles, 0, 5) >= 0,
            $sformatf("%s build, the track beside a refused stub sent once", build.name()));
    end

    // l1 in region 3 and l2 to l6 in region 2's upper edge band
    phis = '{49303, 48910, 48454, 47885, 47316, 46617};
    zs = '{46, -13, -80, -164, -249, -353};
    for (int choice = 0; choice < 2; choice++) begin
      build_e build;
      build = choice ? BUILD_DISPLACED : BUILD_PROMPT;
      model = new(build);
      out = model.run_slot(placed_slot(model, layers, phis, zs, links, cycles));
      check(sent_once(out, links, cycles, 0, 6) >= 0,
            $sformatf("%s build, the track of l1 in region 3 sent once", build.name()));
    end

    // displaced tracks across the edge between regions 3 and 4 and between regions 1 and 2
    model = new(BUILD_DISPLACED);
    phis = '{63122, 63843, 64601, 65505, 66396, 67483};
    zs = '{-1382, -2237, -3230, -4469, -5715, -7253};
    out = model.run_slot(placed_slot(model, layers, phis, zs, links, cycles));
    check(sent_once(out, links, cycles, 0, 6) >= 0, "the track from region 3 into region 4 sent once");

    model = new(BUILD_DISPLACED);
    phis = '{33035, 32944, 32600, 32053, 31448, 30669};
    zs = '{422, 637, 887, 1199, 1511, 1895};
    out = model.run_slot(placed_slot(model, layers, phis, zs, links, cycles));
    check(sent_once(out, links, cycles, 0, 6) >= 0, "the track from region 2 into region 1 sent once");
  endtask

  task automatic test_const_check();
    gct_model model;
    const_bank_t consts;
    int unsigned weights[9][NumSeedTypes] = '{
        '{3, 1, 1, 1, 1, 1, 1, 1},
        '{4, 4, 1, 1, 1, 1, 1, 1},
        '{4, 2, 1, 1, 1, 1, 1, 1},
        '{2, 2, 2, 2, 2, 2, 2, 2},
        '{2, 2, 2, 2, 2, 2, 1, 1},
        '{2, 1, 1, 1, 1, 1, 1, 1},
        '{3, 3, 3, 1, 1, 1, 1, 1},
        '{1, 1, 1, 1, 1, 1, 1, 0},
        '{3, 3, 2, 1, 1, 1, 1, 1}
    };
    int unsigned codes[9] = '{4, 0, 4, 2, 0, 0, 0, 2, 0};

    model = new();
    check(model.check_constants(test_consts()) == 0, "bench constants pass");
    check(model.check_constants(DefaultConsts) == 0, "default constants pass");

    foreach (weights[index]) begin
      int unsigned code;
      consts = test_consts();
      for (int unsigned stype = 0; stype < NumSeedTypes; stype++) begin
        consts.weight[stype] = WeightW'(weights[index][stype]);
      end
      code = model.check_constants(consts);
      check(code == codes[index], $sformatf("weights %p give code %0d", weights[index], code));
    end

    // a type that is not built is not checked
    consts = test_consts();
    consts.weight[NumSeedTypes] = '0;
    consts.fit_quota[5][NumSeedTypes] = 4'd15;
    check(model.check_constants(consts) == 0, "types past the build ignored");

    // the lowest failing code is reported
    consts = test_consts();
    consts.weight[0] = 4'd3;
    consts.fit_quota[5][7] = 4'd2;
    check(model.check_constants(consts) == 1, "quota code ahead of the weight code");
    consts = test_consts();
    consts.weight[0] = 4'd3;
    consts.region_cap[0] = 7'd9;
    check(model.check_constants(consts) == 3, "cap code ahead of the weight code");
  endtask

  // every requester with a full seed buffer, so the event ends on the grant limit
  function automatic slot_out full_event();
    slot_out out;
    seed_t seed;
    stub_t stub;
    out  = new();
    seed = '0;
    stub = '0;
    for (int unsigned m = 0; m < NumMems; m++) out.mem[m].push_back(stub);
    for (int unsigned region = 0; region < NumRegions; region++) begin
      for (int unsigned stype = 0; stype < NumSeedTypes; stype++) begin
        repeat (SeedsPerEngine) out.seeds[region][stype].push_back(seed);
      end
    end
    return out;
  endfunction

  task automatic test_grant_counts();
    gct_model model;
    slot_out out;
    const_bank_t consts;
    int unsigned first[NumSeedTypes] = '{16, 16, 16, 16, 16, 16, 8, 8};
    int unsigned shares[NumSeedTypes] = '{32, 32, 8, 8, 8, 8, 8, 8};

    model = new();
    model.set_const(1'b0, test_consts());

    // at weight 1 every region grants two passes to types 0 to 5 and one to types 6 and 7
    out = full_event();
    model.match(out);
    model.add_grants(out);
    check(out.grants.size() == MatchPasses, "saturated event ends on the grant limit");
    foreach (out.grant_slots[index]) begin
      check(out.grant_slots[index] == index &&
            out.grants[index] / NumSeedTypes == index % NumRegions, $sformatf("grant %0d belongs to region %0d", index, index % NumRegions));
    end
    foreach (first[stype]) begin
      check(out.type_grants[stype] == first[stype] && model.grant_counter[stype] == first[stype],
            $sformatf("type %0d granted %0d passes", stype, first[stype]));
    end
    check(out.match_trunc[0][0] == 8 && out.match_trunc[5][5] == 8 && out.match_trunc[6][6] == 12 &&
          out.match_trunc[7][7] == 12, "match truncation of full buffers");
    foreach (model.arb_ptr[region]) begin
      check(model.arb_ptr[region] == 6 && model.arb_credit[region] == 0,
            $sformatf("pointer of region %0d after its last grant", region));
    end

    // weights summing to 14 make one period of a region's 14 grants from any pointer
    consts = test_consts();
    consts.weight[0] = 4'd4;
    consts.weight[1] = 4'd4;
    model.set_const(1'b1, consts);
    model.swap();
    out = full_event();
    model.match(out);
    model.add_grants(out);
    foreach (shares[stype]) begin
      check(out.type_grants[stype] == shares[stype] &&
            model.grant_counter[stype] == first[stype] + shares[stype],
            $sformatf("type %0d granted its weight in every region", stype));
    end
    check(out.match_trunc[3][0] == 0 && out.match_trunc[3][2] == 12, "shares at weights 4 and 1");
    check(model.arb_ptr[3] == 6 && model.arb_credit[3] == 0, "pointer after one period");

    // 32-bit counters stop at the top
    model.grant_counter[2] = 32'hFFFF_FFFA;
    model.grant_counter[3] = 32'hFFFF_FFF7;
    model.add_grants(out);
    check(model.grant_counter[2] == 32'hFFFF_FFFF && model.grant_counter[3] == 32'hFFFF_FFFF &&
          model.grant_counter[0] == 80, "grant counters saturate");
    model.clear_counters();
    foreach (model.grant_counter[stype]) begin
      check(model.grant_counter[stype] == 0, $sformatf("type %0d counter cleared", stype));
    end
  endtask

  task automatic test_grant();
    gct_model model;
    int unsigned order[$];
    int unsigned slots[$];
    int unsigned expected[$];
    int unsigned expected_slots[$];

    // one region owning every grant
    model = new();
    model.set_const(1'b0, test_consts());
    model.grant('{3, 1, 4}, '{2, 1, 3}, order, slots, 1);
    expected = '{0, 0, 1, 2, 2, 2, 0, 2};
    expected_slots = '{0, 1, 2, 3, 4, 5, 6, 7};
    check(order == expected && slots == expected_slots, "grant sequence of three requesters");
    check(model.arb_ptr[0] == 0 && model.arb_credit[0] == 0,
          "pointer and credit after the sequence");

    model.grant('{60, 60, 60}, '{2, 1, 3}, order, slots, 1);
    check(order.size() == MatchPasses, "grants stop at 112");
    check(order[108] == 0 && order[109] == 0 && order[110] == 1 && order[111] == 2,
          "last grants of a full event");
    check(model.arb_ptr[0] == 2 && model.arb_credit[0] == 2, "credit carried to the next event");

    model.grant('{1, 0, 1}, '{2, 1, 3}, order, slots, 1);
    expected = '{2, 0};
    check(order == expected, "carried credit used first");
    check(model.arb_ptr[0] == 1 && model.arb_credit[0] == 0, "pointer after the carried visit");

    // two regions of two types and four grants each, grant g of region g mod 2
    model = new();
    model.grant('{3, 0, 1, 5}, '{2, 1, 2, 1}, order, slots, 2, 8);
    expected = '{0, 2, 0, 3, 0, 3, 3};
    expected_slots = '{0, 1, 2, 3, 4, 5, 7};
    check(order == expected && slots == expected_slots, "grant 6 unused while region 1 waits");
    check(model.arb_ptr[0] == 1 && model.arb_credit[0] == 0 && model.arb_ptr[1] == 0 &&
          model.arb_credit[1] == 0, "pointers of both regions");

    model.grant('{0, 0, 0, 9}, '{2, 1, 1, 3}, order, slots, 2, 8);
    expected = '{3, 3, 3, 3};
    expected_slots = '{1, 3, 5, 7};
    check(order == expected && slots == expected_slots, "an idle region leaves its grants unused");
    check(model.arb_ptr[0] == 1 && model.arb_credit[0] == 0 && model.arb_ptr[1] == 1 &&
          model.arb_credit[1] == 2, "credit carried by region 1 alone");

    model.grant('{1, 0, 1, 1}, '{2, 1, 1, 1}, order, slots, 2, 8);
    expected = '{0, 3, 2};
    expected_slots = '{0, 1, 3};
    check(order == expected && slots == expected_slots, "carried credit cut to the new weight");
    check(model.arb_ptr[0] == 1 && model.arb_credit[0] == 0 && model.arb_ptr[1] == 1 &&
          model.arb_credit[1] == 0, "pointers after the cut credit");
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
    check(!out.removed[0][0] && out.removed[0][1], "fewer hit layers removed");
    check(!out.removed[3][6], "one shared stub is no duplicate");
    check(!out.removed[5][0] && out.removed[5][6], "equal chi-square, higher id removed");
    check(out.dup_removed[0] == 1 && out.dup_removed[5] == 1 && out.dup_removed[3] == 0,
          "duplicates counted per region");

    model.rank(out);
    check(out.sent.size() == 3, "three tracks sent");
    check(out.sent[0].cid == cid_t'{region: 3, stype: 1, index: 0} && out.sent[1].cid == cid_t
'{region: 5, stype: 0, index: 0} && out.sent[2].cid == cid_t'{region: 0, stype: 0, index: 0},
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

  function automatic real distance(real a, real b);
    return a > b ? a - b : b - a;
  endfunction

  function automatic stub_t stored_stub(int unsigned r, int phi, int z, int unsigned link = 0,
                                        int unsigned cycle = 0);
    stub_t stub;
    stub = '0;
    stub.r = RadiusW'(r);
    stub.phi = PhiStoredW'(phi);
    stub.z = ZW'(z);
    stub.origin = origin_of(link, cycle);
    stub.primary = 1'b1;
    return stub;
  endfunction

  function automatic helix5_t helix5(int rinv, int phi0, int tanl, int z0, int d0);
    return '{rinv: ParW'(rinv), phi0: ParW'(phi0), tanl: ParW'(tanl), z0: ParW'(z0), d0: D0W'(d0)};
  endfunction

  // type 8 triplets in regions 0, 2 and 4 of the displaced build, worked out by hand
  task automatic test_triplet();
    gct_model model;
    gct_model prompt;
    slot_in in;
    slot_out out;
    const_bank_t consts;
    int unsigned third_phi[3][3] = '{'{5400, 5190, 5210}, '{5100, 0, 0}, '{5400, 0, 0}};
    int unsigned thirds[3] = '{3, 1, 1};
    fit5_state alone;
    helix5_t seed;
    track_word_t word;
    int found;
    int slot;

    model = new(BUILD_DISPLACED);
    check(model.num_types == 11 && model.disp[0].d0_gain[8] == 7088 &&
          model.bank[0].fit_quota[3][8] == 2 && model.bank[1].win_phi[10][3] == 153,
          "displaced default constants");

    // match quota for type 8 alone, so the triplet candidate is merged into none
    consts = model.bank[0];
    for (int unsigned region = 0; region < NumRegions; region++) begin
      for (int unsigned stype = 0; stype < NumSeedTypesDisplaced; stype++)
        if (stype != 8) consts.match_quota[region][stype] = '0;
    end
    model.set_const(1'b0, consts);
    in = new();
    in.threshold = 1;

    // l3 and l4 pair and the l5 stubs; region 0 also has l1, l2 and l6 on the projections
    foreach (third_phi[set]) begin
      int unsigned cycles[$];
      stub_word_t stubs[$];
      int unsigned region;
      region = 2 * set;
      cycles = '{1, 2};
      stubs.push_back(make_stub(2, 1000, region, 5000, 1000));
      stubs.push_back(make_stub(3, 1360, region, 5100, 1360));
      for (int unsigned index = 0; index < thirds[set]; index++) begin
        cycles.push_back(3 + index);
        stubs.push_back(make_stub(4, 1720, region, third_phi[set][index], 1720));
      end
      if (set == 0) begin
        cycles.push_back(10);
        stubs.push_back(make_stub(0, 460, 0, 4780, 460));
        cycles.push_back(11);
        stubs.push_back(make_stub(1, 710, 0, 4902, 710));
        cycles.push_back(12);
        stubs.push_back(make_stub(5, 2160, 0, 5294, 2160));
      end
      make_frame(in, set, Tag, cycles, stubs, 20, 1'b0);
    end
    out = model.run_slot(in);

    // pair helix -4552, 18888, 4095, 2, window centre 20800, e3 -40 from the lower of the tie
    check(out.seeds3[0][8].size() == 1, "one type 8 seed in region 0");
    check(out.seeds3[0][8][0].par == helix5(-3469, 19512, 4095, 2, 276), $sformatf(
          "triplet helix %p", out.seeds3[0][8][0].par));
    check(out.seeds3[0][8][0].inner_addr == 0 && out.seeds3[0][8][0].outer_addr == 0 &&
          out.seeds3[0][8][0].third_addr == 1, "third stub of the tie at the lower address");
    check(out.seeds[0][8].size() == 1 && out.seeds[0][8][0].par == helix(-3469, 19512, 4095, 2),
          "four-parameter view of the triplet seed");

    // e3 of -400 gives d0 2768 above d0_max, and a third stub 800 from the centre is outside
    check(out.seeds[2][8].size() == 0 && out.seeds3[2][8].size() == 0, "d0 cut");
    check(out.seeds[4][8].size() == 0 && out.pair_trunc[4][8] == 0 && out.sbuf_trunc[4][8] == 0,
          "no third stub in the window, nothing counted");
    check(out.seeds[2][9].size() + out.seeds[2][10].size() == 0, "no l6 stub for types 9 and 10");

    // projections with the d0 term land on the l1, l2 and l6 stubs
    found = -1;
    foreach (out.cands[0][index]) if (out.cands[0][index].cid == cid(0, 8, 0)) found = index;
    check(found >= 0, "type 8 candidate");
    check(out.cands[0][found].hit == 6'b111111, "triplet candidate hits every layer");
    check(out.cands[0][found].stub[4].origin == origin_of(0, 4) &&
          out.cands[0][found].stub[0].origin == origin_of(0, 10) &&
          out.cands[0][found].stub[1].origin == origin_of(0, 11) &&
          out.cands[0][found].stub[5].origin == origin_of(0, 12), "triplet candidate stubs");
    check(out.type_grants[8] == 1, "one pass to type 8");

    slot = -1;
    foreach (out.lane[0][index]) begin
      if (out.lane[0][index].valid && out.lane[0][index].cid == cid(0, 8, 0)) slot = index;
    end
    check(slot == 8, "type 8 in its first slot after the 8 slots of types 0 to 3");
    check(out.fits5[0][slot].x[4] == out.track_d0[0][8][0], "fitted d0 kept by canonical ID");
    seed = out.seeds3[0][8][0].par;
    alone = fit5(model.bank[0], model.disp[0], 8, seed, out.lane[0][slot].hit,
                 out.lane[0][slot].stub);
    for (int k = 0; k < NumParDisplaced; k++) begin
      check(alone.x[k] == out.fits5[0][slot].x[k], $sformatf("fit called alone, parameter %0d", k));
    end
    check(alone.chi2 == out.fitted[0][slot].chi2, "fit called alone, chi-square");

    check(out.sent.size() == 1 && out.sent[0].cid == cid(0, 8, 0), "the triplet track is sent");
    word = out.words[1];
    check(longint'(word.d0) == alone.x[4] && word.d0 != 0 && word.spare == 0 &&
          longint'(word.rinv) == alone.x[0] && longint'(word.z0) == alone.x[3],
          "track word with d0");

    // the prompt build leaves the triplet types out and sends d0 = 0
    prompt = new();
    out = prompt.run_slot(in);
    check(out.seeds[0][8].size() == 0 && out.type_grants[8] == 0, "no triplet in the prompt build");
    foreach (out.words[index]) begin
      word = out.words[index];
      check(index == 0 || word.d0 == 0, "prompt d0 field");
    end
  endtask

  // 32 l3 stubs with two l4 stubs give 64 pairs of type 8, and one l5 stub confirms them all
  task automatic test_triplet_limits();
    gct_model model;
    slot_in in;
    slot_out out;

    model = new(BUILD_DISPLACED);
    in = new();
    in.threshold = 1;
    for (int unsigned link = 0; link < 4; link++) begin
      int unsigned cycles[$];
      stub_word_t stubs[$];
      for (int unsigned cycle = 0; cycle < 8; cycle++) begin
        cycles.push_back(cycle + 1);
        stubs.push_back(make_stub(2, 1000, 6, 5000 + 4 * cycle + link, 1000));
      end
      make_frame(in, link, Tag, cycles, stubs, 20, 1'b0);
    end
    begin
      int unsigned cycles[$];
      stub_word_t stubs[$];
      cycles = '{1, 2, 3};
      stubs.push_back(make_stub(3, 1360, 6, 5100, 1360));
      stubs.push_back(make_stub(3, 1360, 6, 5101, 1360));
      stubs.push_back(make_stub(4, 1720, 6, 5200, 1720));
      make_frame(in, 4, Tag, cycles, stubs, 20, 1'b0);
    end
    out = model.run_slot(in);

    // pair k issues in cycle k + 1, so pairs 47 to 63 miss the deadline
    check(out.mem[6 * MemsPerRegion + 4].size() == 32, "32 l3 stubs stored");
    check(out.pair_trunc[6][8] == 17, $sformatf("pair truncation %0d", out.pair_trunc[6][8]));
    check(out.seeds3[6][8].size() == 16 && out.seeds[6][8].size() == 16, "seed buffer full");
    check(out.sbuf_trunc[6][8] == 31, $sformatf("seed-buffer truncation %0d",
                                               out.sbuf_trunc[6][8]));
    check(out.seeds3[6][8][15].inner_addr == 7 && out.seeds3[6][8][15].outer_addr == 1 &&
          out.seeds3[6][8][15].third_addr == 0, "last stored seed in issue order");
    check(out.match_trunc[6][8] == 8, "seeds above the match quota of 8");
  endtask

  // five-parameter fit steps 1b and 2b against the specification's closed forms
  task automatic test_fit5_steps();
    gct_model model;
    real pi, worst_g, worst_phi, worst_z, worst_strip;
    longint x[NumParDisplaced];
    longint p1, p2, q1, q2;
    int rinv_values[7] = '{-48704, -20000, -3000, 0, 2500, 17000, 48704};
    int d0_values[7] = '{-2560, -1000, -100, 0, 77, 1500, 2560};
    int radius[6] = '{460, 710, 1000, 1360, 1720, 2160};

    model = new(BUILD_DISPLACED);
    pi = $acos(-1.0);

    // g is 2^29 / (2 pi r), clamped to 18 bits below r = 326, and within 3 LSB of it above
    check(d0_slope(model.bank[0], 0) == 0, "slope at r = 0");
    worst_g = 0.0;
    for (int r = 1; r < 4096; r++) begin
      real exact;
      longint g;
      exact = 2.0 ** 29 / (2.0 * pi * r);
      g = d0_slope(model.bank[0], r);
      if (exact >= 2.0 ** 18 - 1) check(g == 2 ** 18 - 1, $sformatf("slope clamped at r %0d", r));
      else if (distance(real'(g), exact) > worst_g) worst_g = distance(real'(g), exact);
    end
    check(worst_g < 3.0, $sformatf("slope within %f LSB", worst_g));
    foreach (radius[layer]) begin
      check(distance(real'(d0_slope(model.bank[0], radius[layer])),
                     real'(model.disp[0].d0_proj[layer])) <= 2.0,
            $sformatf("slope at the radius of layer %0d against d0_proj", layer));
    end

    // d0 = 0 keeps the prompt prediction of z exactly and of phi within one rounding
    foreach (rinv_values[i]) begin
      foreach (radius[layer]) begin
        x = '{rinv_values[i], 20000, 9000, -300, 0};
        fit5_predict(x, radius[layer], d0_slope(model.bank[0], radius[layer]), p1, p2);
        fit_predict(rinv_values[i], 20000, 9000, -300, radius[layer], q1, q2);
        check(p2 == q2 && (p1 - q1 <= 1 && q1 - p1 <= 1), $sformatf(
              "d0 = 0 prediction at rinv %0d r %0d: %0d %0d against %0d %0d", rinv_values[i],
              radius[layer], p1, p2, q1, q2));
      end
    end

    // within one LSB of phi0 of the exact circle over the d0 range and the pT cut. The z
    // prediction keeps the arcsine term of the prompt helix, which is 21 LSB (0.33 mm) off in
    // L6 at the pT cut with |d0| = 20 mm, so the bound is 4 LSB in the pixel layers L1 to L3
    // and 32 LSB in the strip layers, both far below the z resolution of the layer.
    worst_phi = 0.0;
    worst_z = 0.0;
    worst_strip = 0.0;
    foreach (rinv_values[i]) begin
      foreach (d0_values[j]) begin
        foreach (radius[layer]) begin
          real curv, r_mm, d0_mm, eps, arg, chord, path, phi_exact, z_exact, miss_phi, miss_z;
          x = '{rinv_values[i], 20000, 20000, -300, d0_values[j]};
          fit5_predict(x, radius[layer], d0_slope(model.bank[0], radius[layer]), p1, p2);
          curv = rinv_values[i] * 2.0 * pi / 2.0 ** 29;
          r_mm = radius[layer] / 2.0;
          d0_mm = d0_values[j] / 128.0;
          eps = curv * d0_mm;
          arg = (r_mm * curv / 2.0 * (1.0 + (d0_mm / r_mm) ** 2) + d0_mm / r_mm) / (1.0 + eps);
          phi_exact = 20000.0 - $asin(arg) * 2.0 ** 19 / (2.0 * pi);
          chord = $sqrt((r_mm * r_mm - d0_mm * d0_mm) / (1.0 + eps));
          path = curv == 0.0 ? chord : 2.0 * $asin(curv * chord / 2.0) / curv;
          z_exact = -300.0 + 20000.0 / 2.0 ** 14 * path * 64.0;
          miss_phi = distance(real'(p1), phi_exact);
          miss_z = distance(real'(p2), z_exact);
          if (miss_phi > worst_phi) worst_phi = miss_phi;
          if (layer < 3 && miss_z > worst_z) worst_z = miss_z;
          if (layer >= 3 && miss_z > worst_strip) worst_strip = miss_z;
        end
      end
    end
    check(worst_phi <= 1.0 && worst_z <= 4.0 && worst_strip <= 32.0, $sformatf(
          "exact circle with d0 within %f phi0, %f and %f z0 LSB", worst_phi, worst_z,
          worst_strip));
  endtask

  // whole fits of three generated tracks, seeded by type 8 from their l3, l4 and l5 stubs
  task automatic test_fit5();
    gct_model model;
    fit5_state state;
    helix5_t seed;
    int hits[3][NumLayers][3] = '{
        '{'{460, 5824, 834}, '{710, 6042, 1230}, '{1000, 6036, 1698}, '{1360, 5907, 2200},
          '{1720, 5721, 3000}, '{2160, 5456, 3400}},
        '{'{460, 11995, -1530}, '{710, 12262, -2226}, '{1000, 12712, -3042},
          '{1360, 13351, -4200}, '{1720, 14023, -5000}, '{2160, 14873, -6200}},
        '{'{460, 12371, 210}, '{710, 12325, 306}, '{1000, 12262, 426}, '{1360, 12180, 600},
          '{1720, 12098, 600}, '{2160, 11996, 1000}}
    };
    int seeds[3][5] = '{
        '{12093, 29162, 5711, 2430, 1585},
        '{-32672, 41679, -13176, 1399, -914},
        '{3731, 49958, 1979, -457, 0}
    };
    int fitted[3][5] = '{
        '{12141, 29186, 6545, 797, 1593},
        '{-32452, 41737, -11464, -1941, -920},
        '{3857, 50044, 1644, 188, 42}
    };
    int chi2[3][NumLayers] = '{
        '{11, 72, 70, 27, 53, 28},
        '{50, 348, 24, 41, 27, 19},
        '{2, 18, 16, 5, 22, 16}
    };
    real least_squares[3][5] = '{
        '{12136.3, 29183.3, 6551.3, 789.4, 1593.6},
        '{-32459.1, 41731.8, -11450.7, -1960.1, -921.9},
        '{3859.4, 50045.6, 1641.5, 193.0, 43.7}
    };
    real sigma[3][5] = '{
        '{25.2, 16.3, 36.7, 54.3, 7.1},
        '{24.5, 15.9, 36.7, 54.3, 7.0},
        '{25.2, 16.4, 36.7, 54.4, 7.2}
    };
    stub_t [NumLayers-1:0] candidate;
    int unsigned total;

    model = new(BUILD_DISPLACED);
    foreach (hits[track]) begin
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        candidate[layer] = stored_stub(hits[track][layer][0], hits[track][layer][1],
                                       hits[track][layer][2], layer, track);
      end
      seed = model.triplet_helix(8, model.tracklet(8, candidate[2], candidate[3]), candidate[4]);
      check(seed == helix5(seeds[track][0], seeds[track][1], seeds[track][2], seeds[track][3],
                           seeds[track][4]), $sformatf("seed of track %0d is %p", track, seed));

      state = fit5(model.bank[0], model.disp[0], 8, seed, 6'b111111, candidate);
      total = 0;
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        check(state.chi2_layer[layer] == chi2[track][layer], $sformatf(
              "chi-square of track %0d in layer %0d is %0d", track, layer,
              state.chi2_layer[layer]));
        total += chi2[track][layer];
      end
      check(state.chi2 == total, "total chi-square");
      for (int k = 0; k < NumParDisplaced; k++) begin
        check(state.x[k] == fitted[track][k], $sformatf("parameter %0d of track %0d is %0d", k,
              track, state.x[k]));
        check(distance(real'(state.x[k]), least_squares[track][k]) <= sigma[track][k], $sformatf(
              "parameter %0d of track %0d within one sigma of least squares", k, track));
      end
      check(state.p[0][0] == 2948 && state.p[1][1] == 1195 && state.p[2][2] == 5523 &&
            state.p[3][3] == 12232 && state.p[4][4] == 224 && state.p[0][4] == 726 &&
            state.p[4][1] == 494, "covariance after six layers");
      foreach (state.p[i, j]) check(state.p[i][j] == state.p[j][i], "covariance symmetric");
    end

    // a hit on the prediction keeps the helix and adds no chi-square
    begin
      longint x[NumParDisplaced];
      longint p1, p2;
      stub_t hit;
      x = '{9000, 20000, 8000, -200, 1500};
      fit5_predict(x, 1360, d0_slope(model.bank[0], 1360), p1, p2);
      x[1] += 4 - ((p1 % 4) + 4) % 4;
      x[3] += 8 - ((p2 % 8) + 8) % 8;
      fit5_predict(x, 1360, d0_slope(model.bank[0], 1360), p1, p2);
      state = fit5_start(model.bank[0], model.disp[0], 9, helix5(x[0], x[1], x[2], x[3], x[4]));
      hit = stored_stub(1360, int'(p1 / 4), int'(p2 / 8));
      fit5_update(model.bank[0], state, 3, hit);
      check(state.chi2_layer[3] == 0, "no chi-square for a hit on the prediction");
      for (int k = 0; k < NumParDisplaced; k++) begin
        check(state.x[k] == x[k], "helix kept by a hit on the prediction");
      end
      check(state.p[4][4] < longint'(model.disp[0].cov_init_d0[9]), "d0 variance falls");
    end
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
    test_primary_rank();
    test_band_limit();
    test_band_ports();
    test_band_pairs();
    test_band_position();
    test_visit_own();
    test_visit_groups();
    test_seed();
    test_minus_half();
    test_boundary();
    test_boundary_copies();
    test_far_edge_flood(BUILD_PROMPT);
    test_far_edge_flood(BUILD_DISPLACED);
    test_edge_tracks();
    test_guest_rule();
    test_merge_rule();
    test_grant();
    test_grant_counts();
    test_const_check();
    test_duplicates();
    test_region_duplicates();
    test_fit();
    test_arc();
    test_triplet();
    test_triplet_limits();
    test_triplet_primary();
    test_late_triplets();
    test_fit5_steps();
    test_fit5();
    $display("PASS model unit test, %0d checks", checks);
    $finish;
  end

endmodule
