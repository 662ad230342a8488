  // constant tables written and read back over apb while saturated events run

  localparam int unsigned ReadbackFullRounds = 2;
  localparam int unsigned ReadbackQueueDepth = 2;
  localparam int unsigned ReadbackSpread = 2;
  localparam int unsigned ReadbackRefused = 8;

  bit readback_feeding;
  const_bank_t readback_bank[2];
  int unsigned readback_offsets[$];

  // one saturated event queued whenever the links run short, so no slot is left empty
  task automatic readback_feed();
    while (readback_feeding) begin
      @(negedge clk_i);
      if (readback_feeding && link_queue[0].size() < ReadbackQueueDepth) begin
        tb_event item[$];
        item.push_back(saturated_event());
        queue_frames(item);
      end
    end
  endtask

  function automatic bit readback_unbuilt(int unsigned offset);
    if (offset >= 'h40 && offset < 'h40 + 4 * NumSeedTypesMax)
      return (offset - 'h40) / 4 >= NumSeedTypes;
    if (offset >= 'h80 && offset < 'h80 + 32 * NumSeedTypesMax)
      return (offset - 'h80) / 32 >= NumSeedTypes;
    if (offset >= 'h200 && offset < 'h200 + 128 * NumSeedTypesMax)
      return (offset - 'h200) / 128 >= NumSeedTypes;
    if (offset >= 'h800 && offset < 'hC00) return ((offset - 'h800) % 'h200) / 32 >= NumSeedTypes;
    if (offset >= 'hC00 && offset < 'h1000) return (offset % 64) / 4 >= NumSeedTypes;
    if (offset >= 'h1040 && offset < 'h1040 + 32 * NumSeedTypesMax)
      return (offset - 'h1040) / 32 >= NumSeedTypes;
    return 1'b0;
  endfunction

  // a value for every entry: the fields of the constants check from sets that pass it, the
  // entries of unbuilt seed types and the quality cuts at random over their width, and every
  // other entry a few LSBs from its default, so the saturated events keep every seed buffer full
  function automatic const_bank_t readback_variant(int unsigned weights[NumSeedTypes]);
    int unsigned quotas[NumSeedTypes] = '{2, 2, 2, 2, 1, 1, 1, 1};
    const_bank_t bank;
    bank = DefaultConsts;
    foreach (readback_offsets[index]) begin
      int unsigned offset;
      int unsigned width;
      logic [31:0] value;
      logic [31:0] unused;
      longint wide;
      offset = readback_offsets[index];
      width = probe_table_width(offset);
      value = probe_default(offset);
      if (readback_unbuilt(offset) || offset inside {'h24, 'h28, 'h2C}) begin
        value = $urandom;
      end else if (offset >= 'h40 && offset < 'h80) begin
        value = weights[(offset-'h40)/4];
      end else if (offset >= 'hC00 && offset < 'hE00) begin
        value = urange(SeedsPerEngine, (1 << MatchQuotaW) - 1);
      end else if (offset >= 'hE00 && offset < 'h1000) begin
        value = quotas[((offset%64)/4+(offset-'hE00)/64)%NumSeedTypes];
      end else if (offset >= 'h1200 && offset < 'h1200 + 4 * NumRegions) begin
        value = urange(4, MaxTracks / NumRegions);
      end else if (offset == 'h20) begin
        value = urange(2, 4);
      end else begin
        wide = longint'(value) + srange(-int'(ReadbackSpread), ReadbackSpread);
        if (wide < 0) wide = 0;
        if (wide > (longint'(1) << width) - 1) wide = (longint'(1) << width) - 1;
        value = 32'(wide);
      end
      void'(const_access(bank, BankOffsetW'(offset), 1'b1, value & width_mask(width), unused));
    end
    return bank;
  endfunction

  // every mapped entry of one bank against what was written to it
  task automatic readback_bank_check(logic bank, string what);
    foreach (readback_offsets[index]) begin
      int unsigned offset;
      logic [31:0] expected;
      offset = readback_offsets[index];
      void'(const_access(readback_bank[bank], BankOffsetW'(offset), 1'b0, '0, expected));
      probe_read(bank_address(bank, offset), ADDR_REGISTER, expected,
                 $sformatf("%s, bank %0d", what, bank));
    end
  endtask

  // the request completes in the given slot position and takes effect at the first slot start at
  // least three cycles later
  task automatic readback_swap(int unsigned position);
    longint unsigned done;
    longint unsigned taken;
    logic [ApbDataW-1:0] value;
    logic old_active;
    old_active = sb.state.active;
    wait_slot_cycle((position + SlotCycles - 1) % SlotCycles);
    reg_write(RegSwap, 32'h1);
    done = apb.last_done;

    // the scoreboard takes the request at the edge that completes it, which can run after this one
    @(negedge clk_i);
    if (slot_position(done) != position)
      fail($sformatf("swap request completed in cycle %0d, planned %0d", slot_position(done),
                     position));
    if (!sb.state.pending) fail($sformatf("swap in cycle %0d refused by the bench", position));
    taken = done + SwapDelay + (SlotCycles - (position + SwapDelay) % SlotCycles) % SlotCycles;
    do @(posedge clk_i); while (sb.state.pending);
    if (sb.state.swap_taken != taken)
      fail($sformatf("bench took the swap at cycle %0d, expected %0d", sb.state.swap_taken, taken));
    reg_read(RegStatus, value);
    if (value[1] !== !old_active || value[2] !== 1'b0 || value[7:4] !== 4'h0)
      probe_mismatch($sformatf("STATUS %08h after the swap of a request in cycle %0d", value,
                               position));
  endtask

  // a few writes to the bank in use, each refused
  task automatic readback_refused(logic bank);
    repeat (ReadbackRefused) begin
      int unsigned offset;
      offset = readback_offsets[urange(0, readback_offsets.size() - 1)];
      probe_write_refused(bank_address(bank, offset), $urandom, "table entry of the bank in use");
    end
  endtask

  task automatic readback_wait_shadow(output logic shadow);
    shadow = !sb.state.active;
    do @(posedge clk_i); while (sb.bank_in_use(shadow));
  endtask

  task automatic test_apb_readback_saturated();
    int unsigned full_weights[ReadbackFullRounds][NumSeedTypes] = '{
        '{4, 3, 2, 1, 1, 1, 1, 1},
        '{2, 2, 2, 2, 2, 1, 1, 1}
    };
    int unsigned quick_weights[4][NumSeedTypes] = '{
        '{1, 1, 1, 1, 1, 1, 1, 1},
        '{3, 3, 2, 2, 1, 1, 1, 1},
        '{2, 2, 2, 2, 1, 1, 1, 1},
        '{4, 4, 1, 1, 1, 1, 1, 1}
    };
    int unsigned full_positions[ReadbackFullRounds] = '{LastCycle, 0};
    int unsigned quick_positions[4] = '{LastCycle, SlotCycles - 2, 1, SlotCycles / 2};
    tb_event events[$];
    probe_mismatches = 0;
    apply_reset();
    readback_bank[0] = DefaultConsts;
    readback_bank[1] = DefaultConsts;
    readback_offsets.delete();
    for (int unsigned offset = 0; offset < BankSpan; offset += 4)
      if (probe_table_width(offset) != 0) readback_offsets.push_back(offset);
    watchdog = DefaultWatchdog + 60 * LatencyCycles * SlotCycles;

    start_run();
    events.push_back(saturated_event());
    send_all(events);
    readback_feeding = 1'b1;
    fork
      readback_feed();
    join_none
    wait_events(1);

    // both banks written in full in turn and read back in full, each swap at its own position
    for (int unsigned round = 0; round < ReadbackFullRounds; round++) begin
      const_bank_t variant;
      logic shadow;
      int unsigned order[$];
      variant = readback_variant(full_weights[round]);
      if (const_check(variant) != 0 || sb.state.model.check_constants(variant) != 0)
        fail($sformatf("readback bank %0d fails the constants check", round));
      check_saturated(variant);
      readback_wait_shadow(shadow);
      $display("%0d: bank %0d written in full", cycle, shadow);
      order = readback_offsets;
      order.shuffle();
      foreach (order[index]) begin
        logic [31:0] value;
        logic [31:0] unused;
        void'(const_access(variant, BankOffsetW'(order[index]), 1'b0, '0, value));
        reg_write(bank_address(shadow, order[index]), value);
        void'(const_access(readback_bank[shadow], BankOffsetW'(order[index]), 1'b1, value, unused));
      end
      readback_refused(!shadow);
      $display("%0d: both banks read back", cycle);
      readback_bank_check(shadow, "written shadow bank");
      readback_bank_check(!shadow, "active bank");
      readback_swap(full_positions[round]);
    end

    // weights and a few other entries changed before each swap
    foreach (quick_positions[index]) begin
      logic shadow;
      const_bank_t variant;
      readback_wait_shadow(shadow);
      variant = readback_bank[shadow];
      for (int unsigned stype = 0; stype < NumSeedTypes; stype++)
        variant.weight[stype] = WeightW'(quick_weights[index][stype]);
      if (const_check(variant) != 0) fail("quick readback weights fail the constants check");
      for (int unsigned stype = 0; stype < NumSeedTypes; stype++) begin
        logic [31:0] unused;
        reg_write(bank_address(shadow, 'h40 + 4 * stype), quick_weights[index][stype]);
        void'(const_access(readback_bank[shadow], BankOffsetW'('h40 + 4 * stype), 1'b1,
                           quick_weights[index][stype], unused));
      end
      for (int unsigned stype = 0; stype < NumSeedTypes; stype++)
        probe_read(bank_address(shadow, 'h40 + 4 * stype), ADDR_REGISTER,
                   quick_weights[index][stype], "weight before a swap");
      readback_swap(quick_positions[index]);
    end

    // every entry of both banks once more after the last swap
    $display("%0d: both banks read back after the last swap", cycle);
    readback_bank_check(sb.state.active, "active bank after the last swap");
    readback_bank_check(!sb.state.active, "shadow bank after the last swap");
    readback_feeding = 1'b0;
    probe_verdict("the table readback under saturated events");
  endtask
