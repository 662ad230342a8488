  // corner tests

  localparam longint ParMax = (longint'(1) <<< (ParW - 1)) - 1;
  localparam longint ParMin = -ParMax - 1;
  localparam int unsigned CornerWait = 4000;

  // port capture

  longint unsigned corner_starts[$];
  tb_rules_pkg::tb_port_event corner_tracks[$];
  tb_rules_pkg::tb_port_record corner_records[$];
  tb_rules_pkg::tb_port_event corner_open;
  logic [ReadoutW-1:0] corner_ro_words[$];
  longint unsigned corner_swap_done;
  const_bank_t corner_bank[2];
  logic corner_active;

  // link crc, followed only while a test asks for it
  bit corner_crc_watch;
  logic [31:0] corner_crc[NumLinks];
  bit corner_crc_open[NumLinks];
  logic [NumLinks-1:0] corner_crc_last_word;
  longint unsigned corner_crc_cycles[$];
  logic [NumLinks-1:0] corner_crc_links[$];

  // cover flags, each raised for one cycle
  bit cover_guest_once;
  bit cover_edge_word;
  bit cover_empty_between;
  bit cover_crc_recovered;
  bit cover_swap_last;
  header_word_t corner_prev_header[2];
  longint unsigned corner_prev_delay[2];

  function automatic longint unsigned corner_slot_position(longint unsigned at_cycle);
    if (corner_starts.size() == 0 || at_cycle < corner_starts[0]) return SlotCycles;
    return (at_cycle - corner_starts[0]) % SlotCycles;
  endfunction

  function automatic void corner_clear();
    corner_starts.delete();
    corner_tracks.delete();
    corner_records.delete();
    corner_ro_words.delete();
    corner_open = null;
    corner_crc_cycles.delete();
    corner_crc_links.delete();
    foreach (corner_crc_open[link]) corner_crc_open[link] = 1'b0;
    foreach (corner_prev_header[index]) corner_prev_header[index] = '0;
  endfunction

  function automatic bit is_edge(logic [ParW-1:0] value);
    return value == ParW'(ParMax) || value == ParW'(ParMin);
  endfunction

  always @(posedge clk_i) begin
    int unsigned headers;
    bit track_edge;
    cover_guest_once <= 1'b0;
    cover_edge_word <= 1'b0;
    cover_empty_between <= 1'b0;
    cover_crc_recovered <= 1'b0;
    cover_swap_last <= 1'b0;
    if (!rst_ni) begin
      corner_clear();
    end else begin
      // event starts from the link headers
      headers = 0;
      for (int unsigned link = 0; link < NumLinks; link++) begin
        if (link_frame_valid[link] && link_frame_kind[link] == FRAME_HEADER) headers++;
      end
      if (headers >= AlignCfgReset[4:0]) corner_starts.push_back(cycle);

      // crc of every frame, and a mismatch found at a trailer that shares its cycle with a stub
      corner_crc_last_word = '0;
      if (corner_crc_watch) begin
        for (int unsigned link = 0; link < NumLinks; link++) begin
          if (link_frame_valid[link] && link_frame_kind[link] == FRAME_HEADER) begin
            corner_crc[link] = crc_update(CrcInitial, 64'(link_frame[link]), HeaderBits);
            corner_crc_open[link] = 1'b1;
          end
          if (corner_crc_open[link] && link_stub_valid[link])
            corner_crc[link] = crc_update(corner_crc[link], link_stub[link], StubBits);
          if (corner_crc_open[link] && link_frame_valid[link] &&
              link_frame_kind[link] == FRAME_TRAILER) begin
            corner_crc_open[link] = 1'b0;
            if (link_stub_valid[link] && link_frame[link] != corner_crc[link])
              corner_crc_last_word[link] = 1'b1;
          end
        end
      end
      if (corner_crc_last_word != '0) begin
        corner_crc_cycles.push_back(cycle);
        corner_crc_links.push_back(corner_crc_last_word);
      end

      // track stream
      if (trk_tvalid) begin
        if (corner_open == null) begin
          corner_open = new();
          corner_open.first_cycle = cycle;
        end
        if (trk_tready) begin
          track_edge = is_edge(trk_tdata[127:110]) || is_edge(trk_tdata[109:92]);
          track_edge = track_edge || is_edge(trk_tdata[91:74]) || is_edge(trk_tdata[73:56]);
          if (corner_open.words.size() > 0 && track_edge) cover_edge_word <= 1'b1;
          corner_open.words.push_back(trk_tdata);
          if (corner_open.words.size() == 1) begin
            header_word_t header;
            longint unsigned delay;
            bit single;
            header = trk_tdata;
            delay = corner_starts.size() > 0 ? corner_open.first_cycle - corner_starts[0] -
                SlotCycles * header.number : 0;

            // empty event on time between two events that hit the router budget
            if (corner_prev_header[0].flags.router_budget && corner_prev_header[1].count == 0 &&
                corner_prev_header[1].flags == '0 && corner_prev_delay[1] == LatencyCycles &&
                header.flags.router_budget)
              cover_empty_between <= 1'b1;

            // one failed link whose bad crc sat in its last word, then a clean event
            single = $onehot(corner_prev_header[1].link_err);
            if (single && header.link_err == '0 && corner_starts.size() > 0) begin
              longint unsigned from;
              from = corner_starts[0] + SlotCycles * corner_prev_header[1].number;
              foreach (corner_crc_cycles[index]) begin
                if (corner_crc_cycles[index] >= from && corner_crc_cycles[index] < from + SlotCycles &&
                    (corner_crc_links[index] & corner_prev_header[1].link_err) != '0)
                  cover_crc_recovered <= 1'b1;
              end
            end
            corner_prev_header[0] = corner_prev_header[1];
            corner_prev_delay[0]  = corner_prev_delay[1];
            corner_prev_header[1] = header;
            corner_prev_delay[1]  = delay;
          end
          if (trk_tlast) begin
            corner_tracks.push_back(corner_open);
            corner_open = null;
          end
        end
      end

      // readout stream
      if (ro_tvalid && ro_tready) begin
        corner_ro_words.push_back(ro_tdata);
        if (ro_tlast) begin
          tb_rules_pkg::tb_port_record item;
          item = new();
          if (corner_ro_words.size() == ReadoutRecordWords) begin
            foreach (item.words[index]) item.words[index] = corner_ro_words[index];
            corner_records.push_back(item);
            if (item.words[0][15:8] == 1 && item.words[2][47:32] != 0) cover_guest_once <= 1'b1;
          end
          corner_ro_words.delete();
        end
      end

      // swap requests
      if (psel && penable && pready && pwrite && !pslverr && paddr == RegSwap && pwdata[0]) begin
        corner_swap_done = cycle;
        if (corner_slot_position(cycle) == LastCycle) cover_swap_last <= 1'b1;
      end
    end
  end

  `GCT_COVER(cover_boundary_guest_once, cover_guest_once)
  `GCT_COVER(cover_parameter_at_range_edge, cover_edge_word)
  `GCT_COVER(cover_empty_between_saturated, cover_empty_between)
  `GCT_COVER(cover_crc_last_word_recovered, cover_crc_recovered)
  `GCT_COVER(cover_swap_in_last_cycle, cover_swap_last)

  // helpers

  task automatic corner_setup();
    apply_reset();
    corner_bank[0] = build_defaults();
    corner_bank[1] = build_defaults();
    corner_active  = 1'b0;
  endtask

  // writes every entry of a bank that differs from what it holds
  task automatic corner_load_bank(logic bank, const_bank_t values);
    for (int unsigned offset = 0; offset < (1 << BankOffsetW); offset += 4) begin
      logic [31:0] want;
      logic [31:0] have;
      logic [31:0] unused;
      if (!const_access(values, BankOffsetW'(offset), 1'b0, '0, want)) continue;
      void'(const_access(corner_bank[bank], BankOffsetW'(offset), 1'b0, '0, have));
      if (want == have) continue;
      reg_write(bank_address(bank, offset), want);
      void'(const_access(corner_bank[bank], BankOffsetW'(offset), 1'b1, want, unused));
    end
  endtask

  // a swap while the run bit is clear takes effect three cycles after the request
  task automatic corner_swap_idle();
    logic [ApbDataW-1:0] status;
    reg_write(RegSwap, 32'h1);
    wait_cycles(8);
    corner_active = !corner_active;
    reg_read(RegStatus, status);
    if (status[1] !== corner_active || status[7:4] != 0)
      fail($sformatf("idle swap: STATUS %08h, expected bank %0d active", status, corner_active));
  endtask

  task automatic corner_wait_outputs(int unsigned events);
    longint unsigned limit;
    limit = cycle + LatencyCycles + SlotCycles * events + CornerWait;
    do
      @(posedge clk_i);
    while ((corner_tracks.size() < events || corner_records.size() < events) && cycle < limit);
    if (corner_tracks.size() < events || corner_records.size() < events)
      fail($sformatf(
           "%0d of %0d events and %0d records out by cycle %0d",
           corner_tracks.size(),
           events,
           corner_records.size(),
           cycle
           ));
  endtask

  function automatic stub_word_t corner_stub(int unsigned layer, int unsigned region,
                                             longint local_phi, longint r, longint z);
    return gen.stub_word(layer, int'(r), longint'(region) * RegionSpan + local_phi, int'(z));
  endfunction

  function automatic void corner_compare(string what, logic [63:0] seen, logic [63:0] expected);
    if (seen !== expected) fail($sformatf("%s: seen %016h, expected %016h", what, seen, expected));
  endfunction

  // header, track words and readout record of one event against the rules
  function automatic void corner_check_event(string name, int unsigned index,
                                             tb_rules_pkg::tb_rules_event rules);
    tb_rules_pkg::tb_port_event seen;
    logic [ReadoutW-1:0] record[ReadoutRecordWords];
    seen = corner_tracks[index];
    if (seen.words[0] !== rules.header_word())
      fail($sformatf(
           "%s event %0d header: seen %032h, expected %032h",
           name,
           index,
           seen.words[0],
           rules.header_word()
           ));
    if (seen.words.size() != rules.sent.size() + 1)
      fail($sformatf(
           "%s event %0d: %0d tracks, expected %0d",
           name,
           index,
           seen.words.size() - 1,
           rules.sent.size()
           ));
    foreach (rules.sent[track]) begin
      if (seen.words[track+1] !== rules.track_word(track))
        fail($sformatf(
             "%s event %0d track %0d: seen %032h, expected %032h",
             name,
             index,
             track,
             seen.words[track+1],
             rules.track_word(
                 track
             )
             ));
    end
    rules.record(record);
    foreach (record[word]) begin
      corner_compare($sformatf("%s event %0d record word %0d", name, index, word),
                     corner_records[index].words[word], record[word]);
    end
  endfunction

  task automatic corner_check_counter(logic [ApbAddrW-1:0] address, int unsigned expected,
                                      string what);
    logic [ApbDataW-1:0] value;
    reg_read(address, value);
    if (value != expected)
      fail($sformatf("%s counter %04h reads %0d, expected %0d", what, address, value, expected));
  endtask

  // edge band chains, each sent by its home region

  task automatic test_corner_boundary();
    tb_event events[$];
    int homes[$];
    int others[$];
    int event_sides[$];
    int types[$];
    bit centrals[$];
    int unsigned guests[NumRegions];
    int unsigned merges[NumRegions];
    int regions[5] = '{0, NumRegions - 1, 3, 4, 5};
    int sides[5] = '{-1, 1, 1, -1, 1};
    tb_rules_pkg::tb_rules_event rules;

    corner_setup();
    start_run();
    foreach (regions[index]) begin
      for (int unsigned stype = 0; stype < 3; stype++) begin
        tb_event event_item;
        bit central;
        central = stype == 2;
        event_item = new(random_tag());
        if (!gen.add_track(
                event_item, central ? 0 : stype, regions[index], sides[index], 0.4, 1'b0, central
            ))
          fail("no boundary chain could be placed");
        events.push_back(event_item);
        homes.push_back(regions[index]);
        others.push_back((regions[index] + sides[index] + NumRegions) % NumRegions);
        event_sides.push_back(sides[index]);
        types.push_back(central ? 0 : stype);
        centrals.push_back(central);
      end
    end
    send_all(events);
    corner_wait_outputs(events.size());

    foreach (guests[region]) begin
      guests[region] = 0;
      merges[region] = 0;
    end
    foreach (events[index]) begin
      tb_rules_pkg::tb_port_event seen;
      track_word_t track;
      header_word_t header;
      real inner_phi;
      real outer_phi;
      real inner_r;
      real outer_r;
      real phi0;
      int unsigned guest_count;
      int unsigned merge_count;

      // home phi0 from the generated L1 and L2 stubs, in quarter phi units
      foreach (events[index].stubs[item]) begin
        stub_word_t word;
        word = events[index].stubs[item].word;
        if (word.layer == 0) begin
          inner_phi = real'(word.phi[PhiLocalW-1:0]);
          inner_r   = real'(word.r);
        end else if (word.layer == 1) begin
          outer_phi = real'(word.phi[PhiLocalW-1:0]);
          outer_r   = real'(word.r);
        end
      end
      phi0 = 4.0 * (inner_phi - (outer_phi - inner_phi) * inner_r / (outer_r - inner_r));

      // The region below holds the copies in its upper band, where they form pairs, and every
      // candidate of copies alone is a guest. The region above holds them in its lower band and
      // forms no candidate.
      rules = new(DefaultConsts, events[index].tag, index);
      rules.run(events[index]);
      guest_count = rules.guests[others[index]];
      merge_count = rules.merges[homes[index]];
      if ((guest_count > 0) != (event_sides[index] < 0) || (centrals[index] && merge_count == 0))
        fail($sformatf("boundary event %0d: %0d guests of region %0d and %0d merges by the rules",
                       index, guest_count, others[index], merge_count));
      guests[others[index]] += guest_count;
      merges[homes[index]] += merge_count;

      seen   = corner_tracks[index];
      header = seen.words[0];
      if (seen.words.size() != 2 || header.count != 1)
        fail($sformatf(
             "boundary event %0d (region %0d side %0d type %0d): %0d tracks, expected 1",
             index,
             homes[index],
             others[index],
             types[index],
             seen.words.size() - 1
             ));
      track = seen.words[1];
      if (rules.sent.size() == 1) types[index] = rules.sent[0].stype;
      if (track.cid.region != homes[index] || track.cid.stype != types[index])
        fail($sformatf(
             "boundary event %0d: track of region %0d type %0d, expected region %0d type %0d",
             index,
             track.cid.region,
             track.cid.stype,
             homes[index],
             types[index]
             ));
      if (real'(track.phi0) - phi0 > 256.0 || phi0 - real'(track.phi0) > 256.0)
        fail($sformatf(
             "boundary event %0d: phi0 %0d, expected the home copy near %0.1f",
             index,
             int'(track.phi0),
             phi0
             ));
      if (corner_records[index].words[2][47:32] != guest_count ||
          corner_records[index].words[2][31:16] != merge_count)
        fail($sformatf(
             "boundary event %0d: record counts %0d guests and %0d merges, expected %0d and %0d",
             index,
             corner_records[index].words[2][47:32],
             corner_records[index].words[2][31:16],
             guest_count,
             merge_count
             ));

      // then every word of the event
      corner_check_event("boundary", index, rules);
    end

    for (int unsigned region = 0; region < NumRegions; region++) begin
      corner_check_counter(CntGuestBase + 4 * region, guests[region], "guest");
      corner_check_counter(CntMergeBase + 4 * region, merges[region], "merge");
    end
    $display("corner boundary: %0d edge band chains each sent once, guests %p, merges %p",
             events.size(), guests, merges);
  endtask

  // parameters and projections at their 18-bit limits

  typedef struct {
    string name;
    int unsigned region;
    int unsigned stype;
    longint inner[3];
    longint outer[3];
    int unsigned field;
    int unsigned limit;
  } corner_pair_t;

  localparam int unsigned EdgeMax = 0;
  localparam int unsigned EdgeAbove = 1;
  localparam int unsigned EdgeMin = 2;
  localparam int unsigned EdgeBelow = 3;
  localparam int unsigned BandEdge = 1024;
  localparam longint WideStub = 15384;
  localparam int unsigned RecipFull = 0;
  localparam int unsigned RecipUnit = 1;

  function automatic corner_pair_t corner_pair(string name, int unsigned region, int unsigned stype,
                                               longint inner_phi, longint inner_r, longint inner_z,
                                               longint outer_phi, longint outer_r, longint outer_z,
                                               int unsigned field, int unsigned limit);
    corner_pair_t pair;
    pair.name = name;
    pair.region = region;
    pair.stype = stype;
    pair.inner[0] = inner_phi;
    pair.inner[1] = inner_r;
    pair.inner[2] = inner_z;
    pair.outer[0] = outer_phi;
    pair.outer[1] = outer_r;
    pair.outer[2] = outer_z;
    pair.field = field;
    pair.limit = limit;
    return pair;
  endfunction

  function automatic bit corner_edge_reached(longint raw, int unsigned limit);
    case (limit)
      EdgeMax:   return raw == ParMax;
      EdgeAbove: return raw > ParMax;
      EdgeMin:   return raw == ParMin;
      default:   return raw < ParMin;
    endcase
  endfunction

  // phi0 exactly at its maximum from an inner stub at the largest radius that allows it
  function automatic void corner_phi0_max(const_bank_t bank, output longint inner[3],
                                          output longint outer[3]);
    for (longint spread = 500; spread > 0; spread--) begin
      for (longint radius = (1 << RadiusW) - 1; radius > 0; radius--) begin
        tb_rules_pkg::rule_stub_t a;
        tb_rules_pkg::rule_stub_t b;
        tb_rules_pkg::rule_helix_t helix;
        longint rest;
        a = '{default: 0};
        b = '{default: 0};
        a.r = radius;
        b.r = radius;
        b.phi = -spread;
        helix = tb_rules_pkg::tracklet(bank, 1, a, b);
        rest = ParMax - helix.raw[1];
        if (rest % 4 != 0 || rest / 4 - spread < longint'(bank.edge_band) ||
            rest / 4 >= RegionSpan - longint'(bank.edge_band))
          continue;
        inner = '{rest / 4, radius, 0};
        outer = '{rest / 4 - spread, radius, 0};
        return;
      end
    end
    fail("no inner stub gives phi0 at its maximum");
  endfunction

  task automatic test_corner_range_edges();
    const_bank_t bank;
    corner_pair_t pairs[$];
    corner_pair_t projections[$];
    corner_pair_t fitted;
    corner_pair_t wide;
    longint wide_phi;
    tb_event events[2];
    tb_rules_pkg::tb_rules_event rules[2];
    longint phi0_inner[3];
    longint phi0_outer[3];
    int unsigned clamped;
    int unsigned saturated;

    // constants that pass every pair, with a fit that moves only phi0 of type 0 and keeps the seed
    // helix of type 1, and a wide L6 window of type 1 that reaches copies from the region below
    bank = DefaultConsts;
    bank.edge_band = BandEdge;
    bank.radius[NumLayers-1] = '1;
    bank.z_band = '0;
    bank.min_layers = '0;
    for (int unsigned stype = 0; stype < NumSeedTypes; stype++) begin
      bank.pair_dphi[stype] = '1;
      bank.pair_dz[stype] = '1;
      bank.gap_base[stype] = '0;
      bank.rinv_max[stype] = '1;
      bank.z0_max[stype] = '1;
      bank.gap_recip[stype][RecipFull] = '1;
      bank.gap_recip[stype][RecipUnit] = RecipW'(4096);
      for (int unsigned k = 0; k < 4; k++) bank.cov_init[stype][k] = '0;
      if (stype == 0) bank.cov_init[stype][1] = CovW'(1 << 22);
      for (int unsigned layer = 2; layer < NumLayers; layer++) begin
        bank.win_phi[stype][layer] = WindowW'(64);
        bank.win_z[stype][layer]   = WindowW'(64);
      end
    end
    bank.win_phi[1][NumLayers-1] = '1;

    // the edges are those of seed types 0 and 1, so the other types get no pass
    for (int unsigned region = 0; region < NumRegions; region++) begin
      for (int unsigned stype = 2; stype < NumSeedTypes; stype++) bank.match_quota[region][stype] = '0;
    end
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      bank.var_phi[layer] = layer < 2 ? CovW'(1 << 20) : CovW'(1);
      bank.var_z[layer]   = layer < 2 ? CovW'(1 << 20) : CovW'(1);
    end
    corner_phi0_max(bank, phi0_inner, phi0_outer);

    // inner and outer stub as {local phi, r, z}, the r difference selects the reciprocal
    pairs.push_back(corner_pair("rinv at max", 0, 0, 8000, 0, -100, 7488, 0, -100, 0, EdgeMax));
    pairs.push_back(corner_pair("rinv above max", 1, 0, 8000, 0, -100, 7487, 0, -100, 0, EdgeAbove
                    ));
    pairs.push_back(corner_pair("rinv at min", 2, 0, 8000, 0, -100, 8512, 0, -100, 0, EdgeMin));
    pairs.push_back(corner_pair("rinv below min", 3, 0, 8000, 0, -100, 8513, 0, -100, 0, EdgeBelow
                    ));
    pairs.push_back(corner_pair("tanl at min", 4, 0, 3000, 0, -1, 3000, 0, -2049, 2, EdgeMin));
    pairs.push_back(corner_pair("tanl below min", 5, 0, 3000, 0, -10, 3000, 0, -2059, 2, EdgeBelow
                    ));
    pairs.push_back(corner_pair("z0 at min", 6, 0, 4000, 512, -16384, 4000, 513, -16384, 3, EdgeMin
                    ));
    pairs.push_back(corner_pair(
                    "z0 below min", 7, 0, 4000, 512, -16384, 4000, 513, -16376, 3, EdgeBelow));
    pairs.push_back(corner_pair("tanl at max", 0, 1, 3000, 0, 0, 3000, 0, 2048, 2, EdgeMax));
    pairs.push_back(corner_pair("tanl above max", 1, 1, 3000, 0, 100, 3000, 0, 2149, 2, EdgeAbove));
    pairs.push_back(corner_pair(
                    "phi0 at max",
                    2,
                    1,
                    phi0_inner[0],
                    phi0_inner[1],
                    phi0_inner[2],
                    phi0_outer[0],
                    phi0_outer[1],
                    phi0_outer[2],
                    1,
                    EdgeMax
                    ));
    pairs.push_back(corner_pair("phi0 above max", 3, 1, 15359, 4094, 0, 14859, 4094, 0, 1, EdgeAbove
                    ));
    pairs.push_back(corner_pair("z0 at max", 4, 1, 4000, 512, 16383, 4000, 513, 16376, 3, EdgeMax));
    pairs.push_back(corner_pair(
                    "z0 above max", 5, 1, 4000, 512, 16383, 4000, 513, 16375, 3, EdgeAbove));

    // z projections past both ends, each L3 to L6 stub only in the window of the saturated value
    projections.push_back(corner_pair(
                          "z projection above max", 2, 1, 5000, 0, 0, 5000, 0, 2048, 2, EdgeMax));
    projections.push_back(corner_pair(
                          "z projection below min", 5, 0, 6000, 0, -1, 6000, 0, -2049, 2, EdgeMin));

    // phi0 saturated in the seed and driven past its maximum again by the update
    fitted = corner_pair("phi0 above max in the fit", 0, 0, 15359, 4094, -100, 14859, 4094, -100, 1,
                         EdgeAbove);

    // L6 phi projection past its maximum, where only the wrapped value would reach a stub of the
    // region below, whose copy is stored at -1000
    wide =
        corner_pair("phi projection above max", 6, 1, 15872, 0, 500, 16383, 0, 500, 1, EdgeAbove);

    corner_setup();
    corner_load_bank(1'b1, bank);
    corner_swap_idle();
    start_run();

    // stimulus is void unless each pair reaches its edge
    foreach (pairs[index]) begin
      tb_rules_pkg::rule_stub_t  a;
      tb_rules_pkg::rule_stub_t  b;
      tb_rules_pkg::rule_helix_t helix;
      a = '{default: 0};
      b = '{default: 0};
      a.phi = pairs[index].inner[0];
      a.r = pairs[index].inner[1];
      a.z = pairs[index].inner[2];
      b.phi = pairs[index].outer[0];
      b.r = pairs[index].outer[1];
      b.z = pairs[index].outer[2];
      helix = tb_rules_pkg::tracklet(bank, pairs[index].stype, a, b);
      if (!corner_edge_reached(helix.raw[pairs[index].field], pairs[index].limit))
        fail($sformatf(
             "%s: raw value %0d misses its edge", pairs[index].name, helix.raw[pairs[index].field]
             ));
    end

    begin
      tb_rules_pkg::rule_stub_t a;
      tb_rules_pkg::rule_stub_t b;
      tb_rules_pkg::rule_helix_t helix;
      longint raw;
      a = '{default: 0};
      b = '{default: 0};
      a.phi = wide.inner[0];
      a.z = wide.inner[2];
      b.phi = wide.outer[0];
      b.z = wide.outer[2];
      helix = tb_rules_pkg::tracklet(bank, wide.stype, a, b);
      raw = helix.par[1] - ((helix.par[0] * longint'(bank.radius[NumLayers-1])) >>> 12);
      wide_phi = WideStub - RegionSpan;
      if (raw <= ParMax || tb_rules_pkg::magnitude(
              wide_phi * 4 - (raw - 2 * (ParMax + 1))
          ) > longint'(bank.win_phi[1][NumLayers-1]))
        fail($sformatf("%s: raw value %0d does not tell saturation from wrapping", wide.name, raw));
    end

    events[0] = new(random_tag());
    foreach (pairs[index]) begin
      void'(events[0].place(
          corner_stub(
              0,
              pairs[index].region,
              pairs[index].inner[0],
              pairs[index].inner[1],
              pairs[index].inner[2])
      ));
      void'(events[0].place(
          corner_stub(
              1,
              pairs[index].region,
              pairs[index].outer[0],
              pairs[index].outer[1],
              pairs[index].outer[2])
      ));
    end
    events[1] = new(random_tag());
    foreach (projections[index]) begin
      longint z;
      void'(events[1].place(
          corner_stub(
              0,
              projections[index].region,
              projections[index].inner[0],
              projections[index].inner[1],
              projections[index].inner[2])
      ));
      void'(events[1].place(
          corner_stub(
              1,
              projections[index].region,
              projections[index].outer[0],
              projections[index].outer[1],
              projections[index].outer[2])
      ));
      z = projections[index].limit == EdgeMax ? (1 << (ZW - 1)) - 4 : -(1 << (ZW - 1)) + 4;
      for (int unsigned layer = 2; layer < NumLayers; layer++) begin
        void'(events[1].place(
            corner_stub(
                layer,
                projections[index].region,
                projections[index].inner[0],
                bank.radius[layer],
                z)
        ));
      end
    end
    void'(events[1].place(
        corner_stub(0, fitted.region, fitted.inner[0], fitted.inner[1], fitted.inner[2])
    ));
    void'(events[1].place(
        corner_stub(1, fitted.region, fitted.outer[0], fitted.outer[1], fitted.outer[2])
    ));
    void'(events[1].place(
        corner_stub(0, wide.region, wide.inner[0], wide.inner[1], wide.inner[2])
    ));
    void'(events[1].place(
        corner_stub(1, wide.region, wide.outer[0], wide.outer[1], wide.outer[2])
    ));
    void'(events[1].place(
        corner_stub(
            NumLayers - 1, wide.region - 1, WideStub, bank.radius[NumLayers-1], wide.inner[2])
    ));
    send_all('{events[0], events[1]});

    clamped   = 0;
    saturated = 0;
    foreach (rules[index]) begin
      rules[index] = new(bank, events[index].tag, index);
      rules[index].run(events[index]);
      clamped += rules[index].chi2_clamped;
      saturated += rules[index].x_saturated;
    end
    if (clamped == 0) fail("no layer chi-square reaches its clamp");
    if (saturated == 0) fail("no fitted parameter reaches its limit");
    foreach (rules[1].sent[index]) begin
      if (rules[1].sent[index].region == wide.region && rules[1].sent[index].hit != 6'b000011)
        fail("a saturated phi projection reaches a stub in the rules");
      if (rules[1].sent[index].region != fitted.region &&
          rules[1].sent[index].region != wide.region && rules[1].sent[index].hit != 6'b111111)
        fail("a saturated z projection misses its stub in the rules");
    end

    corner_wait_outputs(2);
    corner_check_event("range edge", 0, rules[0]);
    corner_check_event("projection edge", 1, rules[1]);
    foreach (rules[index]) begin
      foreach (rules[index].sent[track]) begin
        $display("corner range edges: event %0d track %0d %032h", index, track,
                 rules[index].track_word(track));
      end
    end
    $display(
        "corner range edges: %0d and %0d tracks, %0d layer chi-squares clamped, %0d updates saturated",
        rules[0].sent.size(), rules[1].sent.size(), clamped, saturated);
  endtask

  // empty event between saturated ones

  // regions 0 to 3 flooded past every router and seeding limit, regions 4 to 7 carrying more
  // chains than the fit quotas and the region caps take
  function automatic tb_event corner_saturated_event(int unsigned number,
                                                     output tb_rules_pkg::tb_rules_event rules);
    for (int attempt = 0; attempt < 10; attempt++) begin
      tb_event event_item;
      event_item = new(random_tag());

      // six L1 copies of region 0 in one cycle, two over the port limit in each half
      for (int unsigned link = 0; link < PortLimit + 2; link++) begin
        void'(event_item.add_stub(link, 5, corner_stub(0, 0, 8000, DefaultConsts.radius[0], 0)));
      end

      // L1 and L2 memories of both halves past their budget, so every engine meets its pair deadline
      for (int unsigned region = 0; region < NumRegions / 2; region++) begin
        for (int unsigned count = 0; count < 40; count++) begin
          void'(event_item.place(corner_stub(0, region, 8000, DefaultConsts.radius[0], 0)));
          void'(event_item.place(corner_stub(1, region, 8000, DefaultConsts.radius[1], 0)));
        end
        for (int unsigned count = 0; count < 10; count++) begin
          void'(event_item.place(corner_stub(2, region, 2000, DefaultConsts.radius[2], 300)));
          void'(event_item.place(corner_stub(3, region, 2000, DefaultConsts.radius[3], 300)));
        end
      end
      for (int unsigned region = NumRegions / 2; region < NumRegions; region++) begin
        for (int unsigned count = 0; count < ThreadsPerLane + 2; count++) begin
          void'(gen.add_track(event_item, count % 2, region));
        end
      end
      for (int unsigned count = 0; count < 6; count++) begin
        void'(event_item.place(corner_stub(NumLayers + count % 2, count, 100, 0, 0)));
      end

      rules = new(DefaultConsts, event_item.tag, number);
      rules.run(event_item);
      // the match quotas are below the seed buffer, so the match flag may be set too
      if ((rules.flags() & 6'b111011) == 6'b111011) return event_item;
    end
    fail("no saturated event reaches the router, seeding, fit and cap limits together");
    return null;
  endfunction

  task automatic test_corner_empty_between();
    tb_event events[3];
    tb_rules_pkg::tb_rules_event rules[3];
    int unsigned port[NumMems];
    int unsigned budget[NumMems];
    int unsigned unrouted;

    corner_setup();
    start_run();
    events[0] = corner_saturated_event(0, rules[0]);
    events[1] = new(random_tag());
    rules[1]  = new(DefaultConsts, events[1].tag, 1);
    rules[1].run(events[1]);
    events[2] = corner_saturated_event(2, rules[2]);
    send_all('{events[0], events[1], events[2]});

    foreach (port[mem]) begin
      port[mem]   = 0;
      budget[mem] = 0;
    end
    unrouted = 0;
    foreach (rules[index]) begin
      foreach (port[mem]) begin
        port[mem] += rules[index].port_trunc[mem];
        budget[mem] += rules[index].budget_trunc[mem];
      end
      unrouted += rules[index].unrouted;
    end

    corner_wait_outputs(3);
    foreach (events[index]) begin
      if (corner_tracks[index].first_cycle != corner_starts[index] + LatencyCycles)
        fail($sformatf(
             "event %0d header at cycle %0d, %0d cycles after its cycle 0, expected %0d",
             index,
             corner_tracks[index].first_cycle,
             corner_tracks[index].first_cycle - corner_starts[index],
             LatencyCycles
             ));
      corner_check_event("saturated and empty", index, rules[index]);
    end

    for (int unsigned mem = 0; mem < NumMems; mem++) begin
      corner_check_counter(CntPortBase + 4 * mem, port[mem], "port truncation");
      corner_check_counter(CntBudgetBase + 4 * mem, budget[mem], "budget truncation");
    end
    for (int unsigned region = 0; region < NumRegions; region++) begin
      for (int unsigned stype = 0; stype < NumSeedTypes; stype++) begin
        int unsigned engine;
        engine = RegionCounterStride * region + 4 * stype;
        corner_check_counter(
            CntPairBase + engine,
            rules[0].pair_trunc[region][stype] + rules[2].pair_trunc[region][stype],
            "pair truncation");
        corner_check_counter(
            CntSeedBufBase + engine,
            rules[0].sbuf_trunc[region][stype] + rules[2].sbuf_trunc[region][stype],
            "seed-buffer truncation");
        corner_check_counter(CntFitBase + engine,
                             rules[0].fit_trunc[region][stype] + rules[2].fit_trunc[region][stype],
                             "fit truncation");
      end
      corner_check_counter(CntCapBase + 4 * region,
                           rules[0].cap_drops[region] + rules[2].cap_drops[region], "region cap");
      corner_check_counter(CntDupBase + 4 * region,
                           rules[0].dup_removed[region] + rules[2].dup_removed[region],
                           "duplicate");
    end
    corner_check_counter(CntUnrouted, unrouted, "unrouted");
    $display("corner empty between: headers at 1024, %0d and %0d tracks, records %016h %016h %016h",
             rules[0].sent.size(), rules[2].sent.size(), corner_records[0].words[1],
             corner_records[0].words[2], corner_records[0].words[3]);
  endtask

  // bad crc in the last word of one link

  function automatic tb_event corner_link_event(int unsigned failed);
    tb_event event_item;
    int unsigned others[$];
    event_item = new(random_tag());

    // five copies for the L3 memory of region 2 in cycle 10, one from the failing link
    for (int unsigned link = 0; link < NumLinks && others.size() < PortLimit; link++) begin
      if (link != failed) others.push_back(link);
    end
    others.push_back(failed);
    foreach (others[index]) begin
      void'(
          event_item.add_stub(others[index], 10, corner_stub(2, 2, 3000 + 40 * index, 1000, 200)));
    end

    // 33 copies for the L4 memory of region 3, two from the failing link
    for (int unsigned count = 0; count < MemDepth + 1; count++) begin
      int unsigned link;
      link = count < 2 ? failed : (failed + 1 + count) % NumLinks;
      if (link == failed && count >= 2) link = (link + 1) % NumLinks;
      void'(event_item.add_stub(link, 20 + count, corner_stub(3, 3, 500 + 30 * count, 1360, -700)));
    end

    // unrouted layers on the failing link and one other, and the last word in cycle 71
    void'(event_item.add_stub(failed, 60, corner_stub(NumLayers + 1, 4, 10, 0, 0)));
    void'(event_item.add_stub(failed, 61, corner_stub(NumLayers, 4, 20, 0, 0)));
    void'(event_item.add_stub((failed + 5) % NumLinks, 62, corner_stub(NumLayers, 5, 30, 0, 0)));
    void'(event_item.add_stub(failed, LastCycle, corner_stub(4, 4, 6000, 1720, 900)));

    // L3 to L6 noise, which seeds nothing
    repeat (150) begin
      void'(event_item.place(
          corner_stub(
              urange(
                  2, NumLayers - 1
              ),
              urange(
                  0, NumRegions - 1
              ),
              urange(
                  0, RegionSpan - 1
              ),
              1000,
              srange(
                  -6000, 6000))
      ));
    end
    return event_item;
  endfunction

  task automatic test_corner_crc_last_word();
    tb_event events[3];
    tb_rules_pkg::tb_rules_event rules[3];
    tb_rules_pkg::tb_rules_event whole;
    int unsigned failed;
    int unsigned port[NumMems];
    int unsigned budget[NumMems];
    int unsigned unrouted;

    corner_setup();
    corner_crc_watch = 1'b1;
    start_run();
    failed = urange(1, NumLinks - 2);
    foreach (events[index]) events[index] = corner_link_event(failed);
    events[1].set_fault(failed, FAULT_CORRUPT_LAST);
    send_all('{events[0], events[1], events[2]});

    foreach (port[mem]) begin
      port[mem]   = 0;
      budget[mem] = 0;
    end
    unrouted = 0;
    foreach (rules[index]) begin
      rules[index] = new(DefaultConsts, events[index].tag, index);
      if (index == 1) rules[index].link_err[failed] = 1'b1;
      rules[index].run(events[index]);
      foreach (port[mem]) begin
        port[mem] += rules[index].port_trunc[mem];
        budget[mem] += rules[index].budget_trunc[mem];
      end
      unrouted += rules[index].unrouted;
    end

    // the stimulus is void if the failing link's stubs would not change the router counts
    whole = new(DefaultConsts, events[1].tag, 1);
    whole.run(events[1]);
    if (whole.sum_mems(
            whole.port_trunc
        ) == rules[1].sum_mems(
            rules[1].port_trunc
        ) || whole.sum_mems(
            whole.budget_trunc
        ) == rules[1].sum_mems(
            rules[1].budget_trunc
        ) || whole.unrouted == rules[1].unrouted)
      fail("the failing link does not change the router counts");

    corner_wait_outputs(3);
    foreach (events[index])
      corner_check_event($sformatf("link %0d crc", failed), index, rules[index]);

    for (int unsigned link = 0; link < NumLinks; link++) begin
      for (int unsigned cause = 0; cause < LinkCauses; cause++) begin
        corner_check_counter(CntLinkBase + 16 * link + 4 * cause,
                             link == failed && cause == 1 ? 1 : 0, $sformatf(
                             "link %0d cause %0d", link, cause));
      end
    end
    for (int unsigned mem = 0; mem < NumMems; mem++) begin
      corner_check_counter(CntPortBase + 4 * mem, port[mem], "port truncation");
      corner_check_counter(CntBudgetBase + 4 * mem, budget[mem], "budget truncation");
    end
    corner_check_counter(CntUnrouted, unrouted, "unrouted");
    corner_crc_watch = 1'b0;
    $display("corner crc last word: link %0d, record words 1 and 3 %016h %016h, whole %0d %0d %0d",
             failed, corner_records[1].words[1], corner_records[1].words[3], whole.sum_mems(
             whole.port_trunc), whole.sum_mems(whole.budget_trunc), whole.unrouted);
  endtask

  // swap request in cycle 71

  task automatic test_corner_swap_last_cycle();
    const_bank_t banks[2];
    tb_event events[$];
    tb_rules_pkg::tb_rules_event rules[2][$];
    logic old_bank;
    longint unsigned done;
    int unsigned switched;
    localparam int unsigned Events = 8;
    localparam int unsigned SwapEvent = 2;

    // Both banks match and fit every seed type. The new bank has gap reciprocals 1/16 lower and
    // four times the phi variances, so the same stubs give another seed helix and another fit.
    banks[0] = all_types_bank();
    banks[1] = banks[0];
    for (int unsigned stype = 0; stype < NumSeedTypes; stype++) begin
      for (int unsigned index = 0; index < GapEntries; index++) begin
        banks[1].gap_recip[stype][index] = RecipW'(banks[0].gap_recip[stype][index] * 15 / 16);
      end
    end
    for (int unsigned layer = 0; layer < NumLayers; layer++)
      banks[1].var_phi[layer] = CovW'(banks[0].var_phi[layer] * 4);

    corner_setup();
    corner_load_bank(1'b1, banks[0]);
    corner_swap_idle();
    corner_load_bank(1'b0, banks[1]);
    old_bank = corner_active;
    start_run();

    // each event one chain of its own seed type, whose single track has another helix in each bank
    for (int unsigned index = 0; index < Events; index++) begin
      bit found;
      int unsigned stype;
      int unsigned region;
      found = 1'b0;
      stype = index % NumSeedTypes;
      region = index % NumRegions;
      for (int attempt = 0; attempt < 50 && !found; attempt++) begin
        tb_event event_item;
        tb_rules_pkg::tb_rules_event item[2];
        track_word_t old_word;
        track_word_t new_word;
        event_item = new(random_tag());
        if (!gen.add_typed_track(event_item, stype, region)) continue;
        foreach (item[bank]) begin
          item[bank] = new(banks[bank], event_item.tag, index);
          item[bank].run(event_item);
        end
        if (item[0].sent.size() != 1 || item[1].sent.size() != 1) continue;
        old_word = item[0].track_word(0);
        new_word = item[1].track_word(0);
        if (old_word.cid.stype != stype || new_word.cid.stype != stype) continue;
        if ({old_word.rinv, old_word.phi0, old_word.tanl, old_word.z0} ==
            {new_word.rinv, new_word.phi0, new_word.tanl, new_word.z0})
          continue;
        events.push_back(event_item);
        foreach (item[bank]) rules[bank].push_back(item[bank]);
        found = 1'b1;
      end
      if (!found)
        fail($sformatf("no chain of seed type %0d tells the banks apart for event %0d", stype, index));
    end
    send_all(events);

    // request completes in cycle 71 of the slot of event 2
    do @(posedge clk_i); while (corner_starts.size() <= SwapEvent);
    do @(posedge clk_i); while (cycle + 1 != corner_starts[SwapEvent] + SlotCycles - 2);
    reg_write(RegSwap, 32'h1);
    wait_cycles(1);
    done = corner_swap_done;
    if (done != apb.last_done) fail("swap request seen at another cycle by the bench");
    if (done != corner_starts[SwapEvent] + LastCycle)
      fail(
          $sformatf(
          "swap request completes in cycle %0d of its slot, not 71", done - corner_starts[SwapEvent]
          ));

    // the first slot start at least 3 cycles on, which is the one after the next
    corner_wait_outputs(Events);
    switched = Events;
    for (int unsigned index = 0; index < Events; index++) begin
      bit use_new;
      track_word_t track;
      track_word_t expected;
      use_new = corner_starts[index] >= done + SwapDelay;
      if (corner_tracks[index].words.size() != 2)
        fail($sformatf(
             "swap event %0d: %0d tracks, expected 1", index, corner_tracks[index].words.size() - 1
             ));
      track = corner_tracks[index].words[1];
      expected = rules[use_new][index].track_word(0);
      if ({track.rinv, track.phi0, track.tanl, track.z0} !==
          {expected.rinv, expected.phi0, expected.tanl, expected.z0})
        fail($sformatf(
             "swap event %0d from cycle %0d (request done at %0d): helix %0d %0d %0d %0d, expected %0d %0d %0d %0d of the %s bank",
             index,
             corner_starts[index],
             done,
             int'(track.rinv),
             int'(track.phi0),
             int'(track.tanl),
             int'(track.z0),
             int'(expected.rinv),
             int'(expected.phi0),
             int'(expected.tanl),
             int'(expected.z0),
             use_new ? "new" : "old"
             ));
      corner_check_event(use_new ? "swap, new bank" : "swap, old bank", index,
                         rules[use_new][index]);
      if (use_new && switched == Events) switched = index;
    end
    if (switched != SwapEvent + 2) fail($sformatf("bank changes at event %0d", switched));
    $display("corner swap last cycle: request done in cycle 71 at %0d, new bank from event %0d",
             done, switched);
  endtask
