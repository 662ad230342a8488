  // displaced tracks, latency and constant swaps of either build

  localparam int unsigned SwapPositionsQuick = 12;
  localparam longint D0Visible = 128;

  function automatic int unsigned truncations(gct_model_pkg::slot_out out);
    int unsigned total;
    total = out.overflow;
    foreach (out.port_trunc[mem]) total += out.port_trunc[mem] + out.budget_trunc[mem];
    foreach (out.pair_trunc[region, stype]) begin
      total += out.pair_trunc[region][stype] + out.sbuf_trunc[region][stype];
      total += out.match_trunc[region][stype] + out.fit_trunc[region][stype];
    end
    foreach (out.region_cap[region]) total += out.region_cap[region];
    return total;
  endfunction

  // generated displaced tracks from +CASE, at least one triplet track with a visible d0
  task automatic test_d0_tracks();
    tb_event events[$];
    gct_model_pkg::slot_out results[$];
    string path;
    int unsigned triplets;
    int unsigned displaced;
    if (!$value$plusargs("CASE=%s", path)) fail("test d0_tracks needs +CASE=<file>");
    read_cases(path, events);
    apply_reset();
    reg_check(RegBuild, BuildValue, "BUILD");
    start_run();
    send_and_wait(events, results);

    triplets  = 0;
    displaced = 0;
    foreach (results[index]) begin
      for (int unsigned word = 1; word < results[index].words.size(); word++) begin
        track_word_t track;
        longint d0;
        track = results[index].words[word];
        if (track.cid.stype < FirstTripletType) continue;
        triplets++;
        d0 = track.d0;
        if (d0 >= D0Visible || d0 <= -D0Visible) displaced++;
      end
    end
    if (TbBuild == BUILD_DISPLACED && displaced == 0)
      fail($sformatf("%0d triplet tracks and none with |d0| of 1 mm or more", triplets));
    $display("%0d triplet tracks, %0d with |d0| of 1 mm or more", triplets, displaced);
  endtask

  // empty, full and truncated events, whose headers the scoreboard expects exactly 1,024 cycles
  // after their cycle 0
  task automatic test_latency();
    tb_event events[$];
    tb_event empty_slot;
    tb_event quiet;
    gct_model_pkg::slot_out results[$];
    int unsigned kinds[$];
    apply_reset();
    start_run();
    empty_slot = new('0, 1'b1);
    for (int unsigned round = 0; round < 2; round++) begin
      tb_event flooded;
      tb_event flooded_full;
      quiet = new(random_tag());
      events.push_back(quiet);
      kinds.push_back(0);
      events.push_back(full_event(48));
      kinds.push_back(1);
      flooded = new(random_tag());
      flood_region(flooded, 3 + round);
      repeat (24) void'(gen.add_track(flooded, urange(0, TbNumTypes - 1), 3 + round));
      events.push_back(flooded);
      kinds.push_back(2);
      flooded_full = new(random_tag());
      flood_region(flooded_full, 6);
      gen.fill_links(flooded_full);
      events.push_back(flooded_full);
      kinds.push_back(2);
      events.push_back(empty_slot);
    end
    send_all(events);
    wait_events(kinds.size());
    results = sb.state.history[sb.state.history.size()-kinds.size():$];

    // the stimulus is void unless the flooded events truncate and the quiet ones send no track
    foreach (results[index]) begin
      case (kinds[index])
        0:
        if (results[index].words.size() != 1)
          fail($sformatf("event %0d without stubs sends %0d tracks", index,
                         results[index].words.size() - 1));
        2:
        if (truncations(results[index]) == 0)
          fail($sformatf("flooded event %0d truncates nothing", index));
        default: ;
      endcase
    end
  endtask

  // every entry a few LSBs or percent from the given bank, weights and quotas moved between types
  // so that the constants check still passes
  function automatic void swap_variant(const_bank_t base, gct_model_pkg::disp_bank_t base_disp,
                                       output const_bank_t bank, output gct_model_pkg::disp_bank_t disp);
    type_values_t weights;
    weights = by_build('{3, 3, 2, 2, 1, 1, 1, 1}, '{2, 2, 2, 1, 1, 1, 1, 1, 1, 1, 1});
    bank = base;
    disp = base_disp;
    bank.edge_band = bank.edge_band - 8;
    bank.z_band = bank.z_band - 4;
    bank.min_layers = bank.min_layers + 1;
    bank.q_chi2_tight = '0;
    bank.q_chi2_loose = '0;
    bank.q_hits = 3'h7;
    for (int unsigned stype = 0; stype < TbNumTypes; stype++) begin
      bank.weight[stype] = WeightW'(weights[stype]);
      bank.pair_dphi[stype] = bank.pair_dphi[stype] + bank.pair_dphi[stype] / 32 + 1;
      bank.pair_dz[stype] = bank.pair_dz[stype] + bank.pair_dz[stype] / 32 + 1;
      bank.gap_base[stype] = bank.gap_base[stype] - 1;
      for (int unsigned index = 0; index < GapEntries; index++)
        bank.gap_recip[stype][index] = RecipW'((2 ** 24) / (int'(bank.gap_base[stype]) + index));
      bank.rinv_max[stype] = bank.rinv_max[stype] - bank.rinv_max[stype] / 64;
      bank.z0_max[stype] = bank.z0_max[stype] - bank.z0_max[stype] / 64;
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        bank.win_phi[stype][layer] = bank.win_phi[stype][layer] + bank.win_phi[stype][layer] / 32 + 1;
        bank.win_z[stype][layer] = bank.win_z[stype][layer] + bank.win_z[stype][layer] / 32 + 1;
      end
      for (int unsigned par = 0; par < NumCovInit; par++)
        bank.cov_init[stype][par] = bank.cov_init[stype][par] + bank.cov_init[stype][par] / 16;
      for (int unsigned region = 0; region < NumRegions; region++) begin
        if (bank.match_quota[region][stype] > 1)
          bank.match_quota[region][stype] = bank.match_quota[region][stype] - 1;
      end
      if (stype < FirstTripletType) continue;
      disp.trip_dphi[stype] = disp.trip_dphi[stype] + disp.trip_dphi[stype] / 32 + 1;
      disp.trip_dz[stype] = disp.trip_dz[stype] + disp.trip_dz[stype] / 32 + 1;
      disp.d0_max[stype] = disp.d0_max[stype] - 64;
      disp.d0_gain[stype] = disp.d0_gain[stype] + 2;
      disp.rinv_corr[stype] = disp.rinv_corr[stype] - 2;
      disp.phi0_corr[stype] = disp.phi0_corr[stype] + 2;
    end
    for (int unsigned stype = 0; stype < TbNumTypes; stype++)
      disp.cov_init_d0[stype] = disp.cov_init_d0[stype] + disp.cov_init_d0[stype] / 16;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      disp.d0_proj[layer] = disp.d0_proj[layer] + 1;
      bank.radius[layer] = bank.radius[layer] + 1;
      bank.var_phi[layer] = bank.var_phi[layer] + bank.var_phi[layer] / 16;
      bank.var_z[layer] = bank.var_z[layer] + bank.var_z[layer] / 16;
    end

    // one thread moves from type 2 to type 0 in every lane
    for (int unsigned region = 0; region < NumRegions; region++) begin
      bank.fit_quota[region][0] = bank.fit_quota[region][0] + 1;
      bank.fit_quota[region][2] = bank.fit_quota[region][2] - 1;
    end
    for (int unsigned region = 0; region < NumRegions; region++)
      bank.region_cap[region] = bank.region_cap[region] - 1;

    // the prompt build has no tables of its own for d0
    if (TbBuild != BUILD_DISPLACED) disp = base_disp;
    for (int unsigned index = 0; index < FitRecipEntries; index++)
      bank.fit_recip[index] = &bank.fit_recip[index] ? bank.fit_recip[index] - 1 :
          bank.fit_recip[index] + 1;
  endfunction

  // writes every entry of an idle bank that differs from the bench's copy of it
  task automatic swap_load_bank(logic bank, const_bank_t values, gct_model_pkg::disp_bank_t disp);
    for (int unsigned offset = 0; offset < (1 << BankOffsetW); offset += 4) begin
      const_bank_t have;
      gct_model_pkg::disp_bank_t have_disp;
      logic [31:0] want;
      logic [31:0] old;
      have = sb.state.banks[bank];
      have_disp = sb.state.disp_banks[bank];
      if (const_access(values, BankOffsetW'(offset), 1'b0, '0, want)) begin
        void'(const_access(have, BankOffsetW'(offset), 1'b0, '0, old));
      end else if (disp_access(disp, BankOffsetW'(offset), 1'b0, '0, want)) begin
        void'(disp_access(have_disp, BankOffsetW'(offset), 1'b0, '0, old));
      end else begin
        continue;
      end
      if (want != old) reg_write(bank_address(bank, offset), want);
    end
  endtask

  // the two banks give other words for the same event, so a swap taken at the wrong slot fails
  // the word comparison
  function automatic bit banks_differ(tb_event event_item, const_bank_t first, gct_model_pkg::disp_bank_t first_disp,
                                      const_bank_t second, gct_model_pkg::disp_bank_t second_disp);
    gct_model_pkg::slot_out one;
    gct_model_pkg::slot_out other;
    one = preview_event(event_item, first, 1'b1, first_disp);
    other = preview_event(event_item, second, 1'b1, second_disp);
    if (one.words.size() != other.words.size()) return 1'b1;
    for (int index = 1; index < one.words.size(); index++)
      if (one.words[index] != other.words[index]) return 1'b1;
    return 1'b0;
  endfunction

  // swaps requested at slot positions 0 and 71 and at shuffled others, +POSITIONS=72 takes all
  task automatic test_swap_tables();
    const_bank_t bank;
    gct_model_pkg::disp_bank_t disp;
    tb_event events[$];
    int unsigned positions[$];
    int unsigned count;
    int unsigned differing;
    apply_reset();
    swap_variant(sb.state.banks[0], sb.state.disp_banks[0], bank, disp);
    if (const_check(bank) != 0)
      fail($sformatf("the variant bank fails the constants check with code %0d", const_check(bank)));
    swap_load_bank(1'b1, bank, disp);
    wait_cycles(2);
    if (sb.state.banks[1] != bank || sb.state.disp_banks[1] != disp)
      fail("bank 1 holds other values than the variant after loading");

    if (!$value$plusargs("POSITIONS=%d", count)) count = SwapPositionsQuick;
    if (count > SlotCycles) count = SlotCycles;
    for (int unsigned position = 1; position < LastCycle; position++) positions.push_back(position);
    positions.shuffle();
    positions.push_front(LastCycle);
    positions.push_front(0);

    repeat (2 * count + 8) events.push_back(track_event(urange(3, 6), urange(10, 30)));
    differing = 0;
    foreach (events[index]) begin
      differing += banks_differ(events[index], sb.state.banks[0], sb.state.disp_banks[0], bank,
                                disp);
    end
    if (differing < events.size() / 2)
      fail($sformatf("only %0d of %0d events give other words on the two banks", differing,
                     events.size()));

    start_run();
    send_all(events);
    wait_events(1);
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned position;
      position = positions[index];
      wait_slot_cycle((position + SlotCycles - 1) % SlotCycles);
      reg_write(RegSwap, 32'h1);
      if (slot_position(apb.last_done) != position)
        fail($sformatf("swap request missed slot position %0d", position));
      do @(posedge clk_i); while (sb.state.pending);
      if (sb.state.check_code != 0)
        fail($sformatf("swap at position %0d refused with code %0d", position, sb.state.check_code));
      wait_cycles(urange(2, 20));
    end
  endtask
