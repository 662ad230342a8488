  // register map, limits and stream tests written from the interface specification

  localparam int unsigned ProbeReportLimit = 40;
  localparam logic [ApbAddrW-1:0] ProbeCounterSpaceEnd = 16'h1000;
  localparam int unsigned BankSpan = 1 << BankOffsetW;
  localparam int unsigned ChainSpacing = 1600;
  localparam int unsigned ChainFirstPhi = 1100;

  typedef enum int unsigned {
    ADDR_UNMAPPED,
    ADDR_REGISTER,
    ADDR_COUNTER,
    ADDR_WRITE_ONLY,
    ADDR_UNBUILT
  } addr_kind_e;

  int unsigned probe_mismatches;

  // every mismatch is printed up to a limit, and the test fails at its end
  function automatic void probe_mismatch(string what);
    probe_mismatches++;
    if (probe_mismatches <= ProbeReportLimit) $display("MISMATCH %0d: %s", cycle, what);
  endfunction

  task automatic probe_verdict(string what);
    if (probe_mismatches != 0) fail($sformatf("%0d mismatches in %s", probe_mismatches, what));
  endtask

  task automatic probe_access(input logic write, input logic [ApbAddrW-1:0] address,
                              input logic [ApbDataW-1:0] wdata, output logic [ApbDataW-1:0] rdata,
                              output logic error, output int unsigned waits);
    tb_apb_request item;
    item = new();
    item.write = write;
    item.address = address;
    item.wdata = wdata;
    apb.transfer(item);
    rdata = item.rdata;
    error = item.error;
    waits = item.waits;
  endtask

  // address classes of the control and counter space
  function automatic addr_kind_e probe_kind(logic [ApbAddrW-1:0] address);
    int unsigned offset;
    int unsigned stype;
    if (address <= RegEventCount) return ADDR_REGISTER;
    if (address >= RegSpyCtrl && address <= RegSpyStatus) return ADDR_REGISTER;
    if (address >= CntLinkBase && address < CntLinkBase + 16 * NumLinks)
      return address[3:2] < LinkCauses ? ADDR_COUNTER : ADDR_UNMAPPED;
    if (address >= CntPortBase && address < CntPairBase) return ADDR_COUNTER;

    // counters per region and seed type, seed types 0 to 10 exist in the map
    if (address >= CntPairBase && address < CntGuestBase) begin
      offset = (int'(address) - int'(CntPairBase)) % (RegionCounterStride * NumRegions);
      stype  = (offset % RegionCounterStride) / 4;
      if (stype < TbNumTypes) return ADDR_COUNTER;
      if (stype < NumSeedTypesMax) return ADDR_UNBUILT;
      return ADDR_UNMAPPED;
    end
    if (address >= CntGuestBase && address <= CntSpySize) return ADDR_COUNTER;
    if (address == RegCounterClear) return ADDR_WRITE_ONLY;

    // grant counters of seed types 0 to 10
    if (address >= CntGrantBase && address < CntGrantBase + 4 * NumSeedTypesMax)
      return address <= CntGrantLast ? ADDR_COUNTER : ADDR_UNBUILT;
    return ADDR_UNMAPPED;
  endfunction

  // width of a constant table entry by its offset in a bank, 0 where no entry is mapped
  function automatic int unsigned probe_table_width(int unsigned offset);
    int unsigned field;
    int unsigned group;
    if (offset % 4 != 0) return 0;
    if (offset < 'h18) return RadiusW;
    case (offset)
      'h18: return 13;
      'h1C: return 14;
      'h20: return 3;
      'h24, 'h28: return 16;
      'h2C: return 3;
      default: ;
    endcase
    if (offset >= 'h40 && offset < 'h40 + 4 * NumSeedTypesMax) return 4;
    if (offset >= 'h80 && offset < 'h80 + 32 * NumSeedTypesMax) begin
      field = (offset % 32) / 4;
      case (field)
        0, 1: return 16;
        2: return 13;
        3, 4: return 17;
        default: return 0;
      endcase
    end
    if (offset >= 'h200 && offset < 'h200 + 128 * NumSeedTypesMax) return 18;
    if (offset >= 'h800 && offset < 'h800 + 32 * NumSeedTypesMax)
      return (offset % 32) / 4 < NumLayers ? 16 : 0;
    if (offset >= 'hA00 && offset < 'hA00 + 32 * NumSeedTypesMax)
      return (offset % 32) / 4 < NumLayers ? 16 : 0;
    if (offset >= 'hC00 && offset < 'hC00 + 64 * NumRegions)
      return (offset % 64) / 4 < NumSeedTypesMax ? 5 : 0;
    if (offset >= 'hE00 && offset < 'hE00 + 64 * NumRegions)
      return (offset % 64) / 4 < NumSeedTypesMax ? 4 : 0;
    if (offset >= 'h1000 && offset < 'h1000 + 4 * NumLayers) return 24;
    if (offset >= 'h1020 && offset < 'h1020 + 4 * NumLayers) return 24;
    if (offset >= 'h1040 && offset < 'h1040 + 32 * NumSeedTypesMax) begin
      group = (offset - 'h1040) % 32;
      return group / 4 < 4 ? 24 : 0;
    end
    if (offset >= 'h1200 && offset < 'h1200 + 4 * NumRegions) return 7;
    if (offset >= 'h1400 && offset < 'h1400 + 4 * FitRecipEntries) return 18;
    return 0;
  endfunction

  function automatic logic [ApbDataW-1:0] probe_default(int unsigned offset);
    const_bank_t bank;
    logic [31:0] value;
    bank = DefaultConsts;
    void'(const_access(bank, BankOffsetW'(offset), 1'b0, '0, value));
    return value;
  endfunction

  // one read checked against its class, and against the expected value when asked
  task automatic probe_read(logic [ApbAddrW-1:0] address, addr_kind_e kind,
                            logic [ApbDataW-1:0] expected, string name, bit check_value = 1'b1);
    logic [ApbDataW-1:0] value;
    logic error;
    int unsigned waits;
    probe_access(1'b0, address, '0, value, error, waits);
    case (kind)
      ADDR_REGISTER, ADDR_COUNTER: begin
        if (error)
          probe_mismatch($sformatf("read of %s at %04h completes with pslverr", name, address));
        if (waits != (kind == ADDR_COUNTER ? 2 : 0))
          probe_mismatch($sformatf("read of %s at %04h takes %0d wait states", name, address, waits
                         ));
      end
      ADDR_UNMAPPED: begin
        if (!error)
          probe_mismatch($sformatf("read of unmapped %04h completes without pslverr", address));
        expected = '0;
        check_value = 1'b1;
      end
      ADDR_UNBUILT: begin
        expected = '0;
        check_value = 1'b1;
      end
      default: ;
    endcase
    if (check_value && value !== expected)
      probe_mismatch(
          $sformatf("read of %s at %04h returns %08h, expected %08h", name, address, value, expected
          ));
  endtask

  task automatic probe_write_refused(logic [ApbAddrW-1:0] address, logic [ApbDataW-1:0] wdata,
                                     string name);
    logic [ApbDataW-1:0] value;
    logic error;
    int unsigned waits;
    probe_access(1'b1, address, wdata, value, error, waits);
    if (!error)
      probe_mismatch($sformatf("write of %s at %04h completes without pslverr", name, address));
  endtask

  function automatic logic [ApbDataW-1:0] probe_register_value(logic [ApbAddrW-1:0] address);
    case (address)
      RegId: return IdValue;
      RegBuild: return BuildValue;
      RegCtrl: return 32'(sb.state.run);
      RegSwap: return 32'(sb.state.pending);
      RegStatus: return sb.expected_status();
      RegLinkEn: return 32'(sb.state.enable);
      RegAlignCfg: return {20'h0, 4'(sb.state.loss), 3'h0, 5'(sb.state.threshold)};
      RegIrqStatus: return sb.expected_irq_status();
      RegIrqEnable: return 32'(sb.state.irq_enable) | 32'(sb.spy_irq_enable) << IrqSpyDrop;
      RegEventCount: return sb.state.event_count;
      RegSpyCtrl: return 32'(sb.spy.ctrl);
      RegSpyTag: return 32'(sb.spy.spy_tag);
      RegSpyEvery: return 32'(sb.spy.every);
      RegSpyStatus: return sb.spy.status(cycle);
      default: return '0;
    endcase
  endfunction

  // every address of the control and counter space, with the values of counters and of the
  // status that moves with traffic left unchecked while events run
  task automatic probe_sweep_control(bit moving);
    for (int unsigned address = 0; address < ProbeCounterSpaceEnd; address += 4) begin
      addr_kind_e kind;
      logic [ApbDataW-1:0] expected;
      bit check_value;
      kind = probe_kind(ApbAddrW'(address));
      if (kind == ADDR_WRITE_ONLY) continue;
      expected = kind == ADDR_REGISTER ? probe_register_value(ApbAddrW'(address)) : '0;
      check_value = !moving;
      if (kind == ADDR_REGISTER && !(address inside {RegSwap, RegStatus, RegIrqStatus, RegEventCount,
                                                     RegSpyStatus}))
        check_value = 1'b1;
      probe_read(ApbAddrW'(address), kind, expected, kind.name(), check_value);
    end
  endtask

  task automatic probe_sweep_high(int unsigned stride);
    for (int unsigned address = ProbeCounterSpaceEnd; address < BankBase; address += stride)
      probe_read(ApbAddrW'(address), ADDR_UNMAPPED, '0, "unmapped");
    for (int unsigned address = BankBase + 2 * BankSpan; address < 32'h10000; address += stride)
      probe_read(ApbAddrW'(address), ADDR_UNMAPPED, '0, "unmapped");
  endtask

  function automatic logic [ApbDataW-1:0] width_mask(int unsigned width);
    return ApbDataW'((longint'(1) << width) - 1);
  endfunction

  task automatic test_apb_map();
    logic [ApbDataW-1:0] value;
    logic error;
    int unsigned waits;
    tb_event events[$];
    probe_mismatches = 0;
    apply_reset();

    // every address after reset
    $display("%0d: control and counter space after reset", cycle);
    probe_sweep_control(1'b0);
    probe_sweep_high('h200);

    // writes to read-only and unmapped addresses fail and change nothing
    $display("%0d: writes to read-only and unmapped addresses", cycle);
    for (int unsigned address = 0; address < ProbeCounterSpaceEnd; address += 4) begin
      addr_kind_e kind;
      kind = probe_kind(ApbAddrW'(address));
      if (kind == ADDR_WRITE_ONLY) continue;
      if (kind == ADDR_REGISTER && !(address inside {RegId, RegBuild, RegStatus, RegEventCount,
                                                     RegSpyStatus}))
        continue;
      probe_write_refused(ApbAddrW'(address), $urandom | 32'h1, kind.name());
    end
    for (int unsigned address = ProbeCounterSpaceEnd; address < BankBase; address += 'h200)
      probe_write_refused(ApbAddrW'(address), $urandom | 32'h1, "unmapped");
    for (int unsigned address = BankBase + 2 * BankSpan; address < 32'h10000; address += 'h200)
      probe_write_refused(ApbAddrW'(address), $urandom | 32'h1, "unmapped");
    probe_access(1'b1, RegCounterClear, 32'h0, value, error, waits);
    if (error) probe_mismatch("COUNTER_CLEAR write of 0 completes with pslverr");

    // read-write spy registers keep their own bits
    for (int unsigned round = 0; round < 8; round++) begin
      logic [ApbAddrW-1:0] spy_registers[3] = '{RegSpyCtrl, RegSpyTag, RegSpyEvery};
      foreach (spy_registers[index]) begin
        probe_access(1'b1, spy_registers[index], $urandom, value, error, waits);
        if (error) probe_mismatch($sformatf("write of %04h completes with pslverr", spy_registers[index]));
        @(posedge clk_i);
        probe_read(spy_registers[index], ADDR_REGISTER, probe_register_value(spy_registers[index]),
                   "spy register");
      end
      probe_access(1'b1, RegIrqEnable, $urandom, value, error, waits);
      @(posedge clk_i);
      probe_read(RegIrqEnable, ADDR_REGISTER, probe_register_value(RegIrqEnable), "IRQ_ENABLE");
    end
    reg_write(RegSpyCtrl, 32'h0);
    reg_write(RegSpyTag, 32'h0);
    reg_write(RegSpyEvery, 32'h0);
    reg_write(RegIrqEnable, 32'h0);
    for (int unsigned address = 0; address < ProbeCounterSpaceEnd; address += 4) begin
      addr_kind_e kind;
      kind = probe_kind(ApbAddrW'(address));
      if (kind == ADDR_REGISTER || kind == ADDR_COUNTER)
        probe_read(ApbAddrW'(address), kind, kind == ADDR_COUNTER ? '0 : probe_register_value(
                   ApbAddrW'(address)), kind.name());
    end

    // every address again while events run, and failing writes among them
    $display("%0d: control and counter space while events run", cycle);
    start_run();
    repeat (12) events.push_back(track_event(urange(1, 5), urange(10, 60)));
    send_all(events);
    wait_events(1);
    probe_sweep_control(1'b1);
    for (int unsigned group = 0; group < ProbeCounterSpaceEnd; group += 16) begin
      addr_kind_e  kind;
      int unsigned address;
      address = group + 4 * urange(0, 3);
      kind = probe_kind(ApbAddrW'(address));
      if (kind == ADDR_COUNTER || kind == ADDR_UNMAPPED || kind == ADDR_UNBUILT)
        probe_write_refused(ApbAddrW'(address), $urandom | 32'h1, kind.name());
    end
    probe_verdict("the register map");
  endtask

  task automatic test_apb_tables();
    tb_event events[$];
    logic [ApbDataW-1:0] value;
    logic error;
    int unsigned waits;
    probe_mismatches = 0;
    apply_reset();

    // the active bank holds the default set, and unmapped offsets answer with pslverr
    $display("%0d: bank 0 after reset", cycle);
    for (int unsigned offset = 0; offset < BankSpan; offset += 4) begin
      if (probe_table_width(offset) == 0) begin
        probe_read(bank_address(1'b0, offset), ADDR_UNMAPPED, '0, "unmapped table offset");
      end else begin
        probe_read(bank_address(1'b0, offset), ADDR_REGISTER, probe_default(offset), "table entry");
      end
    end

    // the shadow bank takes every entry at full width
    $display("%0d: bank 1 written at full width", cycle);
    for (int unsigned offset = 0; offset < BankSpan; offset += 4) begin
      int unsigned width;
      width = probe_table_width(offset);
      if (width == 0) begin
        probe_write_refused(bank_address(1'b1, offset), '1, "unmapped table offset");
        continue;
      end
      if (offset % 'h40 == 0)
        probe_read(bank_address(1'b1, offset), ADDR_REGISTER, probe_default(offset),
                   "shadow entry");
      probe_access(1'b1, bank_address(1'b1, offset), '1, value, error, waits);
      if (error || waits != 0)
        probe_mismatch($sformatf(
                       "shadow write at %04h: pslverr %0d, %0d wait states",
                       bank_address(
                           1'b1, offset
                       ),
                       error,
                       waits
                       ));
    end

    // read back after every write, so an entry overwritten by another address shows
    $display("%0d: bank 1 read back, bank 0 refusing writes", cycle);
    for (int unsigned offset = 0; offset < BankSpan; offset += 4) begin
      if (probe_table_width(offset) == 0) continue;
      probe_read(bank_address(1'b1, offset), ADDR_REGISTER, width_mask(probe_table_width(offset)),
                 "shadow entry after all writes");
    end
    for (int unsigned offset = 0; offset < BankSpan; offset += 'h40) begin
      if (probe_table_width(offset) == 0) continue;
      probe_write_refused(bank_address(1'b0, offset), '1, "active table entry");
      probe_read(bank_address(1'b0, offset), ADDR_REGISTER, probe_default(offset), "active entry");
    end

    // both banks read while events run on the active one
    $display("%0d: both banks while events run", cycle);
    start_run();
    repeat (8) events.push_back(track_event(urange(1, 5), urange(10, 60)));
    send_all(events);
    wait_events(1);
    for (int unsigned offset = 0; offset < BankSpan; offset += 'h20) begin
      if (probe_table_width(offset) == 0) continue;
      probe_read(bank_address(1'b0, offset), ADDR_REGISTER, probe_default(offset), "active entry");
      probe_read(bank_address(1'b1, offset), ADDR_REGISTER, width_mask(probe_table_width(offset)),
                 "shadow entry");
    end
    probe_verdict("the constant tables");
  endtask

  // constants check

  task automatic probe_status_field(logic [ApbDataW-1:0] status, int unsigned low,
                                    int unsigned width, int unsigned expected, string what);
    int unsigned seen;
    seen = (status >> low) & ((1 << width) - 1);
    if (seen != expected)
      probe_mismatch($sformatf(
                     "%s: STATUS %08h, field [%0d +: %0d] %0d, expected %0d",
                     what,
                     status,
                     low,
                     width,
                     seen,
                     expected
                     ));
  endtask

  typedef int unsigned probe_types_t[NumSeedTypesMax];

  function automatic probe_types_t probe_types(int unsigned t0, int unsigned t1, int unsigned t2,
                                               int unsigned t3, int unsigned t4, int unsigned t5,
                                               int unsigned t6, int unsigned t7,
                                               int unsigned unbuilt = 0);
    probe_types_t values;
    values = '{t0, t1, t2, t3, t4, t5, t6, t7, unbuilt, unbuilt, unbuilt};
    return values;
  endfunction

  // fit quotas of region 3 and the weights from the trial, every other region on the base quotas,
  // and the fit quota of an unbuilt type in region 4
  task automatic probe_swap_trial(string what, int unsigned code, probe_types_t quotas,
                                  probe_types_t weights, int unsigned unbuilt_quota,
                                  int unsigned caps[NumRegions]);
    logic shadow;
    logic old_active;
    logic [ApbDataW-1:0] value;
    longint unsigned done;
    string label;
    probe_types_t base;
    old_active = sb.state.active;
    shadow = !old_active;
    base = probe_types(2, 2, 2, 2, 1, 1, 1, 1);
    for (int unsigned region = 0; region < NumRegions; region++) begin
      for (int unsigned stype = 0; stype < NumSeedTypesMax; stype++) begin
        int unsigned quota;
        quota = region == 3 ? quotas[stype] : stype < TbNumTypes ? base[stype] : 0;
        if (region == 4 && stype == TbNumTypes) quota = unbuilt_quota;
        reg_write(bank_address(shadow, 'hE00 + 64 * region + 4 * stype), quota);
      end
      reg_write(bank_address(shadow, 'h1200 + 4 * region), caps[region]);
    end
    for (int unsigned stype = 0; stype < NumSeedTypesMax; stype++)
      reg_write(bank_address(shadow, 'h40 + 4 * stype), weights[stype]);
    if (const_check(sb.state.banks[shadow]) != code)
      fail($sformatf("%s: the bench's constants check gives code %0d, the trial plans %0d", what,
                     const_check(sb.state.banks[shadow]), code));
    if (sb.state.model.check_constants(sb.state.banks[shadow]) != code)
      fail($sformatf("%s: the model's constants check gives code %0d, the trial plans %0d", what,
                     sb.state.model.check_constants(sb.state.banks[shadow]), code));
    reg_write(RegIrqStatus, 32'hF);

    reg_write(RegSwap, 32'h1);
    done = apb.last_done;
    reg_read(RegStatus, value);
    if (apb.last_done != done + 2) fail("status read not back to back with the swap request");
    label = {what, ", two cycles after the request"};
    probe_status_field(value, 1, 1, old_active, label);
    if (code == 0) probe_status_field(value, 2, 1, 1, label);

    wait_cycles(4);
    reg_read(RegStatus, value);
    label = {what, ", after the swap cycle"};
    probe_status_field(value, 1, 1, code == 0 ? !old_active : old_active, label);
    probe_status_field(value, 2, 1, 0, label);
    probe_status_field(value, 4, 4, code, label);
    reg_read(RegIrqStatus, value);
    if (value[IrqSwapDone] != (code == 0) || value[IrqSwapRefused] != (code != 0))
      probe_mismatch($sformatf("%s: IRQ_STATUS %08h after the swap cycle", what, value));
    if (irq !== |(value[IrqBits-1:0] & sb.state.irq_enable))
      probe_mismatch($sformatf("%s: irq_o %0d with IRQ_STATUS %08h", what, irq, value));
    reg_read(RegSwap, value);
    if (value !== '0)
      probe_mismatch($sformatf("%s: SWAP reads %08h after the swap cycle", what, value));
  endtask

  task automatic test_const_check();
    int unsigned caps[NumRegions];
    int unsigned one_cap[NumRegions];
    int unsigned wide_cap[NumRegions];
    probe_types_t quotas;
    probe_types_t ones;
    tb_event events[$];
    probe_mismatches = 0;
    apply_reset();
    reg_write(RegIrqEnable, 32'h6);
    foreach (caps[region]) begin
      caps[region] = 8;
      one_cap[region] = region == 0 ? 64 : 0;
      wide_cap[region] = region == NumRegions - 1 ? 127 : 0;
    end
    quotas = probe_types(2, 2, 2, 2, 1, 1, 1, 1);
    ones = probe_types(1, 1, 1, 1, 1, 1, 1, 1, 1);

    // fit quotas, code 1
    probe_swap_trial("base quotas, weights 1", 0, quotas, ones, 0, caps);
    probe_swap_trial("fit quotas summing to 13", 1, probe_types(3, 2, 2, 2, 1, 1, 1, 1), ones, 0,
                     caps);
    probe_swap_trial("fit quota 12 of seed type 7", 0, probe_types(0, 0, 0, 0, 0, 0, 0, 12), ones,
                     0, caps);
    probe_swap_trial("fit quotas 12 and 1", 1, probe_types(12, 1, 0, 0, 0, 0, 0, 0), ones, 0, caps);
    probe_swap_trial("fit quotas 6 and 6 of seed types 0 and 1", 0,
                     probe_types(6, 6, 0, 0, 0, 0, 0, 0), ones, 0, caps);
    probe_swap_trial("fit quota 15 of seed type 8", 0, quotas, ones, 15, caps);

    // weights, codes 2 and 4
    probe_swap_trial("weight 0 of seed type 0", 2, quotas, probe_types(0, 1, 1, 1, 1, 1, 1, 1, 1),
                     0, caps);
    probe_swap_trial("weight 0 of seed type 7", 2, quotas, probe_types(1, 1, 1, 1, 1, 1, 1, 0, 1),
                     0, caps);
    probe_swap_trial("weights summing to 16", 2, quotas, probe_types(2, 2, 2, 2, 2, 2, 2, 2, 1), 0,
                     caps);
    probe_swap_trial("weights 4, 4, 2 and five 1", 2, quotas,
                     probe_types(4, 4, 2, 1, 1, 1, 1, 1, 1), 0, caps);
    probe_swap_trial("weights 4, 4 and six 1", 0, quotas, probe_types(4, 4, 1, 1, 1, 1, 1, 1, 1),
                     0, caps);
    probe_swap_trial("weights 4, 3, 2 and five 1", 0, quotas,
                     probe_types(4, 3, 2, 1, 1, 1, 1, 1, 1), 0, caps);
    probe_swap_trial("weights 2, 2, 2, 2 and four 1", 0, quotas,
                     probe_types(2, 2, 2, 2, 1, 1, 1, 1, 1), 0, caps);
    probe_swap_trial("weights five 2 and three 1", 0, quotas,
                     probe_types(2, 2, 2, 2, 2, 1, 1, 1, 1), 0, caps);
    probe_swap_trial("weight 3 beside seven 1", 4, quotas,
                     probe_types(3, 1, 1, 1, 1, 1, 1, 1, 1), 0, caps);
    probe_swap_trial("weight 3 of seed type 7 beside 2 and six 1", 4, quotas,
                     probe_types(2, 1, 1, 1, 1, 1, 1, 3, 1), 0, caps);
    probe_swap_trial("weights 5, 2 and six 1", 4, quotas, probe_types(5, 2, 1, 1, 1, 1, 1, 1, 1), 0,
                     caps);
    probe_swap_trial("weights 5, 3 and six 1", 4, quotas, probe_types(1, 1, 1, 1, 1, 1, 3, 5, 1), 0,
                     caps);
    probe_swap_trial("weights 3, 3, 2, 2 and four 1", 0, quotas,
                     probe_types(3, 3, 2, 2, 1, 1, 1, 1, 1), 0, caps);
    probe_swap_trial("weights 3, 2, 2, 2 and four 1", 0, quotas,
                     probe_types(3, 2, 2, 2, 1, 1, 1, 1, 1), 0, caps);
    probe_swap_trial("weights 4, 2, 2 and five 1", 4, quotas,
                     probe_types(4, 2, 2, 1, 1, 1, 1, 1, 1), 0, caps);
    probe_swap_trial("weights 4, 2 and six 1", 4, quotas, probe_types(4, 2, 1, 1, 1, 1, 1, 1, 1), 0,
                     caps);
    probe_swap_trial("weights six 2 and two 1", 0, quotas, probe_types(2, 2, 2, 2, 2, 2, 1, 1, 1),
                     0, caps);
    probe_swap_trial("weights seven 2 and 1", 2, quotas, probe_types(1, 2, 2, 2, 2, 2, 2, 2, 1), 0,
                     caps);
    probe_swap_trial("weight 0 of seed type 8", 0, quotas,
                     probe_types(1, 1, 1, 1, 1, 1, 1, 1, 0), 0, caps);
    probe_swap_trial("weight 15 of seed type 8 beside 4, 4 and six 1", 0, quotas,
                     probe_types(4, 4, 1, 1, 1, 1, 1, 1, 15), 0, caps);

    // caps, code 3, and the lowest of several failing codes
    caps[2] = 9;
    probe_swap_trial("caps summing to 65", 3, quotas, ones, 0, caps);
    probe_swap_trial("quota, weight and caps failing", 1, probe_types(13, 0, 0, 0, 0, 0, 0, 0),
                     probe_types(0, 1, 1, 1, 1, 1, 1, 1, 1), 0, caps);
    probe_swap_trial("weight and caps failing", 2, quotas, probe_types(15, 1, 1, 1, 1, 1, 1, 1, 1),
                     0, caps);
    probe_swap_trial("caps and the weight rule failing", 3, quotas,
                     probe_types(3, 1, 1, 1, 1, 1, 1, 1, 1), 0, caps);
    probe_swap_trial("quota and the weight rule failing", 1, probe_types(13, 0, 0, 0, 0, 0, 0, 0),
                     probe_types(3, 1, 1, 1, 1, 1, 1, 1, 1), 0, one_cap);
    probe_swap_trial("one cap of 64", 0, quotas, ones, 0, one_cap);
    probe_swap_trial("one cap of 127", 3, quotas, ones, 0, wide_cap);
    caps[2] = 8;
    probe_swap_trial("weights 4, 4 and six 1 again", 0, quotas,
                     probe_types(4, 4, 1, 1, 1, 1, 1, 1, 1), 0, caps);

    // events on the bank of the last swap
    start_run();
    repeat (6) events.push_back(track_event(urange(2, 5), urange(10, 40)));
    send_all(events);
    drain();
    probe_verdict("the constants check");
  endtask

  // events at the limits

  function automatic stub_word_t probe_stub(int unsigned layer, int unsigned region, int local_phi,
                                            int z);
    longint phi;
    phi = longint'(region) * RegionSpan + local_phi;
    if (phi < 0) phi += NumRegions * RegionSpan;
    return gen.stub_word(
        layer, int'(DefaultConsts.radius[layer]), phi % (NumRegions * RegionSpan), z
    );
  endfunction

  function automatic void probe_add(tb_event event_item, int unsigned link, int unsigned at_cycle,
                                    stub_word_t word);
    if (!event_item.add_stub(link, at_cycle, word))
      fail($sformatf("stub on link %0d cycle %0d placed twice", link, at_cycle));
  endfunction

  // a straight chain through the origin at one azimuth, z of twice the radius towards the type's half
  function automatic bit probe_chain(tb_event event_item, int unsigned region, int unsigned stype,
                                     int unsigned position);
    int local_phi;
    local_phi = ChainFirstPhi + ChainSpacing * position + 400 * stype;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      int z;
      z = 2 * int'(DefaultConsts.radius[layer]);
      if (SeedLayers[stype].half == HalfMinus) z = -z;
      if (!event_item.place(probe_stub(layer, region, local_phi, z))) return 1'b0;
    end
    return 1'b1;
  endfunction

  // copies at and one over the port, budget, pair, seed buffer, quota and cap limits
  function automatic tb_event probe_limit_event(bit over);
    tb_event event_item;
    int unsigned extra;
    int unsigned outer_count;
    int unsigned spread;
    extra = over ? 1 : 0;
    event_item = new(random_tag());

    // four copies for the L3 memory of region 4 in cycle 10, one from each neighbour's edge band,
    // so each band takes one of the two ports that the primary copies leave
    for (int unsigned link = 0; link < PortLimit + extra; link++) begin
      int local_phi;
      int unsigned region;
      region = link == 1 ? 5 : link == 3 ? 3 : 4;
      local_phi = link == 1 ? 150 : link == 3 ? RegionSpan - 250 : 8000 + 50 * link;
      probe_add(event_item, link, 10, probe_stub(2, region, local_phi, 300 * link));
    end

    // stubs in the z band of L1 go to both halves of region 1
    for (int unsigned link = 0; link < PortLimit + extra; link++) begin
      probe_add(event_item, link, 20, probe_stub(0, 1, 9000 + 200 * link, 0));
    end

    // 32 copies for the L4 memory of region 0, four a cycle
    for (int unsigned index = 0; index < MemDepth + extra; index++) begin
      probe_add(event_item, index % PortLimit, 30 + index / PortLimit, probe_stub(
                3, 0, 3000 + 97 * index, 50 * index));
    end

    // two inner stubs of region 2, type 0, with 32 and 15 (16) outer partners give 47 (48) pairs
    spread = DefaultConsts.pair_dphi[0] - (over ? 90 : 70);
    probe_add(event_item, 5, 0, probe_stub(0, 2, 8000, -920));
    probe_add(event_item, 5, 1, probe_stub(0, 2, 8000 + spread, -920));
    for (int unsigned index = 0; index < MemDepth; index++) begin
      probe_add(event_item, 6 + index % PortLimit, 2 + index / PortLimit, probe_stub(
                1, 2, 8000 - 400 + 20 * index, -1420));
    end

    // one inner stub of region 6, type 1, and 16 (17) outer stubs, every pair a seed
    probe_add(event_item, 10, 0, probe_stub(0, 6, 6000, 920));
    outer_count = SeedsPerEngine + extra;
    for (int unsigned index = 0; index < outer_count; index++) begin
      probe_add(event_item, 11 + index % PortLimit, 1 + index / PortLimit, probe_stub(
                1, 6, 6000 + index, 1420));
    end
    return event_item;
  endfunction

  // chains for the fit quota of region 3, the region cap of region 5 and the match quota of region 7
  function automatic tb_event probe_chain_event(bit over);
    tb_event event_item;
    int unsigned extra;
    extra = over ? 1 : 0;
    event_item = new(random_tag());
    for (int unsigned index = 0; index < 6 + extra; index++) begin
      if (!probe_chain(event_item, 3, 0, index)) fail("fit quota chain not placed");
    end
    for (int unsigned index = 0; index < 4 + extra; index++) begin
      if (!probe_chain(event_item, 5, 0, index)) fail("region cap chain not placed");
    end
    for (int unsigned index = 0; index < 4; index++) begin
      if (!probe_chain(event_item, 5, 1, index + 4)) fail("region cap chain not placed");
    end
    for (int unsigned index = 0; index < 5 + extra; index++) begin
      if (!probe_chain(event_item, 7, 0, index)) fail("match quota chain not placed");
    end
    return event_item;
  endfunction

  function automatic int unsigned probe_sum(int unsigned values[NumMems]);
    int unsigned total;
    total = 0;
    foreach (values[index]) total += values[index];
    return total;
  endfunction

  task automatic probe_expect_count(string what, int unsigned seen, int unsigned expected);
    if (seen != expected)
      probe_mismatch($sformatf(
                     "stimulus void, %s is %0d in the model, planned %0d", what, seen, expected));
  endtask

  task automatic test_limits();
    tb_event events[$];
    gct_model_pkg::slot_out results[$];
    logic [ApbDataW-1:0] value;
    probe_mismatches = 0;
    apply_reset();

    // a match quota of 5 for region 7, seed type 0, in bank 1, swapped in before the run, with
    // the fit quotas of types 0 and 1 at 6, so the chains found by the other types are truncated
    reg_write(bank_address(1'b1, 'hC00 + 64 * 7), 32'd5);
    for (int unsigned region = 0; region < NumRegions; region++) begin
      for (int unsigned stype = 0; stype < TbNumTypes; stype++)
        reg_write(bank_address(1'b1, 'hE00 + 64 * region + 4 * stype), stype < 2 ? 6 : 0);
    end
    reg_write(RegSwap, 32'h1);
    wait_cycles(6);
    reg_read(RegStatus, value);
    if (value[1] !== 1'b1)
      probe_mismatch($sformatf("bank 1 not active after an idle swap, STATUS %08h", value));
    start_run();

    events.push_back(probe_limit_event(1'b0));
    events.push_back(probe_limit_event(1'b1));
    events.push_back(probe_chain_event(1'b0));
    events.push_back(probe_chain_event(1'b1));
    send_and_wait(events, results);

    // the model must place every event at its corner
    for (int unsigned over = 0; over < 2; over++) begin
      gct_model_pkg::slot_out limit;
      gct_model_pkg::slot_out chains;
      limit  = results[over];
      chains = results[2+over];
      probe_expect_count($sformatf("port truncation, event %0d", over), probe_sum(limit.port_trunc),
                         3 * over);
      probe_expect_count($sformatf("budget truncation, event %0d", over), probe_sum(
                         limit.budget_trunc), over);
      probe_expect_count($sformatf("pair truncation of region 2, event %0d", over),
                         limit.pair_trunc[2][0], over);
      probe_expect_count($sformatf("seed buffer truncation of region 6, event %0d", over),
                         limit.sbuf_trunc[6][1], over);
      probe_expect_count($sformatf("seeds of region 6, event %0d", over), limit.seeds[6][1].size(),
                         SeedsPerEngine);
      probe_expect_count($sformatf("fit truncation of region 3, event %0d", 2 + over),
                         chains.fit_trunc[3][0], over);
      probe_expect_count($sformatf("region cap drops of region 5, event %0d", 2 + over),
                         chains.region_cap[5], over);
      probe_expect_count($sformatf("match truncation of region 7, event %0d", 2 + over),
                         chains.match_trunc[7][0], over);
      probe_expect_count($sformatf("tracks, event %0d", 2 + over), chains.words.size() - 1,
                         6 + 8 + 5);
    end
    probe_verdict("the limit events");
  endtask

  // stream patterns

  task automatic test_stream_patterns();
    tb_event events[$];
    apply_reset();
    start_run();
    sb.on_time_check = 1'b0;

    // one-cycle gaps on both streams under heavy events, so the track backlog grows into drops
    trk_sink.set_periodic(2, 1, 0);
    ro_sink.set_periodic(2, 1, 1);
    trk_sink.set_mode(SINK_PERIODIC);
    ro_sink.set_mode(SINK_PERIODIC);
    repeat (12) events.push_back(track_event(40, 20));
    send_and_wait_count(events);

    // one low cycle at cycle 1024 of every slot, and readout taking one word in 19 cycles
    events.delete();
    repeat (12) events.push_back(track_event(urange(2, 8), urange(10, 40)));
    trk_sink.set_periodic(SlotCycles, 1, sb.state.align_cycle + LatencyCycles);
    ro_sink.set_periodic(19, 18, 0);
    send_and_wait_count(events);

    // stretches of low that drift against the slots, with one event of many tracks
    events.delete();
    repeat (4) events.push_back(track_event(urange(2, 8), urange(10, 40)));
    events.push_back(track_event(48, 0));
    repeat (5) events.push_back(track_event(urange(2, 8), urange(10, 40)));
    trk_sink.set_periodic(SlotCycles + 1, 30, 0);
    ro_sink.set_periodic(SlotCycles + 1, 70, 5);
    send_and_wait_count(events);

    // both streams held low for 20 slots, then a slow drain
    events.delete();
    repeat (24) events.push_back(track_event(urange(2, 8), urange(10, 40)));
    trk_sink.set_mode(SINK_LOW);
    ro_sink.set_mode(SINK_LOW);
    send_all(events);
    wait_events(20);
    trk_sink.set_periodic(3, 2, 0);
    ro_sink.set_periodic(3, 1, 0);
    trk_sink.set_mode(SINK_PERIODIC);
    ro_sink.set_mode(SINK_PERIODIC);
    wait_events(4);
    if (sb.expected_counter(CntPageDrop) == 0)
      fail("stimulus void, no event dropped by the page rule");
  endtask

  task automatic send_and_wait_count(tb_event events[$]);
    send_all(events);
    wait_events(events.size());
  endtask

  // interrupts while events run

  task automatic probe_irq_check(string what, logic [IrqBits-1:0] expected_status,
                                 logic [IrqBits-1:0] care);
    logic [ApbDataW-1:0] value;
    reg_read(RegIrqStatus, value);
    if (irq !== |(value[IrqBits-1:0] & sb.state.irq_enable))
      probe_mismatch($sformatf(
                     "%s: irq_o %0d with IRQ_STATUS %08h and IRQ_ENABLE %0h",
                     what,
                     irq,
                     value,
                     sb.state.irq_enable
                     ));
    if (((value[IrqBits-1:0] ^ expected_status) & care) != 0 || value[31:IrqBits] != 0)
      probe_mismatch(
          $sformatf(
          "%s: IRQ_STATUS %08h, expected %0h in bits %0h", what, value, expected_status, care));
  endtask

  task automatic test_irq_run();
    tb_event events[$];
    tb_event empty_slot;
    probe_mismatches = 0;
    apply_reset();
    reg_write(RegAlignCfg, 32'h0000_020D);
    reg_write(RegIrqEnable, 32'hF);
    start_run();
    empty_slot = new('0, 1'b1);

    // one empty slot between events is short of a loss of 2, two in a row are not
    events.push_back(track_event(2, 10));
    events.push_back(empty_slot);
    events.push_back(track_event(2, 10));
    events.push_back(track_event(2, 10));
    events.push_back(empty_slot);
    events.push_back(empty_slot);
    events.push_back(track_event(2, 10));
    repeat (6) events.push_back(track_event(urange(1, 4), 20));
    send_all(events);
    wait_events(2);
    wait_slot_cycle(35);
    probe_irq_check("after one empty slot", 4'b0000, 4'b0001);
    wait_events(1);
    wait_slot_cycle(35);
    probe_irq_check("in the first of two empty slots", 4'b0000, 4'b0001);
    wait_events(1);
    wait_slot_cycle(35);
    probe_irq_check("after two empty slots", 4'b0001, 4'b0001);

    // writes of zero and of unused bits clear nothing, a one clears its own bit only
    reg_write(RegIrqStatus, 32'hFFFF_FFF0);
    probe_irq_check("after a write of zeros", 4'b0001, 4'b0001);
    reg_write(RegIrqEnable, 32'h0);
    probe_irq_check("with every enable off", 4'b0001, 4'b0001);
    reg_write(RegIrqEnable, 32'h1);
    reg_write(RegIrqStatus, 32'h1);
    probe_irq_check("after clearing alignment lost", 4'b0000, 4'b0001);

    // swap done and swap refused while events run
    reg_write(bank_address(1'b1, 'h2C), 32'h6);
    reg_write(RegIrqEnable, 32'h2);
    reg_write(RegSwap, 32'h1);
    do @(posedge clk_i); while (sb.state.pending);
    wait_cycles(4);
    probe_irq_check("after a swap", 4'b0010, 4'b0110);
    reg_write(RegIrqStatus, 32'h2);
    probe_irq_check("after clearing swap done", 4'b0000, 4'b0110);
    do @(posedge clk_i); while (sb.bank_in_use(!sb.state.active));
    wait_cycles(8);
    reg_write(bank_address(!sb.state.active, 'h1200), 32'd9);
    reg_write(RegIrqEnable, 32'h4);
    reg_write(RegSwap, 32'h1);
    wait_cycles(4);
    probe_irq_check("after a refused swap", 4'b0100, 4'b0110);

    // readout records dropped while the readout stream stalls
    events.delete();
    repeat (24) events.push_back(track_event(urange(1, 4), 20));
    ro_sink.set_mode(SINK_LOW);
    send_all(events);
    wait_events(ReadoutFifoWords / ReadoutRecordWords + 2);
    wait_cycles(LatencyCycles);
    reg_write(RegIrqEnable, 32'h8);
    probe_irq_check("with readout stalled", 4'b1000, 4'b1000);
    drain();

    // every bit cleared once no slot can start, so that no empty slot sets alignment lost again
    reg_write(RegCtrl, 32'h0);
    wait_cycles(2 * SlotCycles);
    reg_write(RegIrqEnable, 32'hF);
    reg_write(RegIrqStatus, 32'hF);
    probe_irq_check("after clearing every bit", 4'b0000, 4'b1111);
    probe_verdict("the interrupt checks");
  endtask

  // link enables and the vote, changed while the links are idle

  task automatic test_link_enable();
    tb_event events[$];
    tb_event event_item;
    apply_reset();
    start_run();
    events.push_back(track_event(4, 40));
    send_all(events);
    wait_links();

    // link 0 disabled, so link 1 decides the tag, and link 0 may carry anything
    reg_write(RegLinkEn, LinkEnReset & ~32'h21);
    events.delete();
    event_item = track_event(4, 60);
    event_item.set_fault(0, FAULT_WRONG_TAG);
    event_item.set_fault(5, FAULT_BAD_CRC);
    events.push_back(event_item);
    event_item = track_event(4, 60);
    for (int unsigned link = 0; link < NumLinks; link++) begin
      event_item.tag_override[link] = 1'b1;
      event_item.link_tag[link] = link == 0 ? 12'h111 : 12'h222;
    end
    events.push_back(event_item);
    send_all(events);
    wait_links();

    // twelve links enabled against a threshold of 13, so every slot is empty
    reg_write(RegLinkEn, 32'h0000_0FFF);
    events.delete();
    repeat (3) events.push_back(track_event(3, 30));
    send_all(events);
    wait_links();

    // threshold 0 behaves as 1, so the lowest enabled link alone gives the tag
    reg_write(RegAlignCfg, 32'h0000_0400);
    events.delete();
    event_item = track_event(3, 30);
    for (int unsigned link = 0; link < NumLinks; link++) begin
      event_item.tag_override[link] = 1'b1;
      event_item.link_tag[link] = 12'(12'h300 + link);
    end
    events.push_back(event_item);
    send_all(events);
    wait_links();

    // threshold 24 with every link enabled, one missing header empties the slot
    reg_write(RegLinkEn, LinkEnReset);
    reg_write(RegAlignCfg, 32'h0000_0418);
    events.delete();
    events.push_back(track_event(3, 30));
    event_item = track_event(3, 30);
    event_item.set_fault(17, FAULT_NO_HEADER);
    events.push_back(event_item);
    events.push_back(track_event(3, 30));
    send_all(events);
    wait_links();

    // the lowest links disabled with the default threshold
    reg_write(RegAlignCfg, AlignCfgReset);
    reg_write(RegLinkEn, 32'h00FF_F000);
    events.delete();
    repeat (3) events.push_back(track_event(4, 40));
    send_all(events);
    wait_links();
    reg_write(RegLinkEn, LinkEnReset);
    events.delete();
    repeat (2) events.push_back(track_event(4, 40));
    send_all(events);
  endtask

  // run bit cleared while events are in flight and set again

  task automatic test_run_restart();
    tb_event events[$];
    logic [ApbDataW-1:0] value;
    longint unsigned last_start;
    apply_reset();
    start_run();
    repeat (30) events.push_back(track_event(urange(1, 4), urange(10, 40)));
    send_all(events);
    wait_events(6);
    wait_slot_cycle(30);
    reg_write(RegCtrl, 32'h0);
    wait_cycles(SlotCycles + 4);
    last_start = sb.state.last_event_start;
    reg_read(RegStatus, value);
    if (value[0] !== 1'b0)
      fail($sformatf("aligned a slot after the run bit was cleared, STATUS %08h", value));

    // set again while the last events are in flight, the new search waits for their emission
    reg_write(RegCtrl, 32'h1);
    wait_events(4);
    if (sb.state.align_cycle <= last_start + WinEmit)
      fail("bench aligned before the emission strobe of the events in flight");
    wait_cycles(urange(100, 300));

    // a swap while the run bit is clear takes effect three cycles after its request
    reg_write(RegCtrl, 32'h0);
    wait_cycles(SlotCycles + 4);
    reg_write(bank_address(!sb.state.active, 'h2C), 32'h6);
    reg_write(RegSwap, 32'h1);
    wait_cycles(8);
    reg_check(RegStatus, sb.expected_status(), "STATUS after a swap with the run bit clear");
    reg_write(RegCtrl, 32'h1);
    events.delete();
    repeat (20) events.push_back(track_event(urange(1, 4), urange(10, 40)));
    send_all(events);
  endtask

  // reset returns every register, both banks and the counters to their reset values

  task automatic test_reset_state();
    tb_event events[$];
    logic [ApbDataW-1:0] value;
    probe_mismatches = 0;
    apply_reset();
    reg_write(RegAlignCfg, 32'h0000_030C);
    reg_write(RegIrqEnable, 32'h1F);
    reg_write(RegSpyTag, 32'h0000_0ABC);
    reg_write(RegSpyEvery, 32'h1);
    reg_write(RegSpyCtrl, 32'hF);
    reg_write(RegLinkEn, 32'h00FF_FFFE);
    reg_write(bank_address(1'b1, 'h2C), 32'h6);
    reg_write(bank_address(1'b1, 'h1400), 32'h1_2345);
    reg_write(RegSwap, 32'h1);
    wait_cycles(6);
    reg_write(bank_address(1'b0, 'h24), 32'h55);
    reg_write(bank_address(1'b0, 'h0), 32'h123);
    start_run();
    repeat (20) events.push_back(track_event(urange(1, 4), urange(10, 40)));
    send_all(events);
    wait_events(12);

    // a swap request pending when reset comes
    reg_write(RegSwap, 32'h1);
    rst_ni <= 1'b0;
    wait_cycles(ResetHold);
    rst_ni <= 1'b1;
    @(posedge clk_i);
    flush_links();
    wait_cycles(ResetCycles);

    probe_sweep_control(1'b0);
    for (int unsigned offset = 0; offset < BankSpan; offset += 4) begin
      if (probe_table_width(offset) == 0) continue;
      probe_read(bank_address(1'b0, offset), ADDR_REGISTER, probe_default(offset),
                 "table entry after reset");
      if (offset % 'h40 == 0 || offset == 'h1400 || offset == 'h2C)
        probe_read(bank_address(1'b1, offset), ADDR_REGISTER, probe_default(offset),
                   "table entry after reset");
    end
    reg_read(RegStatus, value);
    if (value !== 32'h8) probe_mismatch($sformatf("STATUS %08h after reset", value));
    if (irq !== 1'b0) probe_mismatch("irq_o high after reset");
    probe_verdict("the reset values");

    events.delete();
    start_run();
    repeat (6) events.push_back(track_event(urange(1, 4), urange(10, 40)));
    send_all(events);
  endtask

  // swap requests completing at many slot positions while events run

  task automatic test_swap_positions();
    tb_event events[$];
    int unsigned positions[$];
    logic [ApbDataW-1:0] value;
    probe_mismatches = 0;
    apply_reset();

    // bank 1 clears every quality bit, so each track word shows its bank
    reg_write(bank_address(1'b1, 'h24), 32'h0);
    reg_write(bank_address(1'b1, 'h28), 32'h0);
    reg_write(bank_address(1'b1, 'h2C), 32'h7);
    start_run();
    repeat (56) events.push_back(track_event(urange(2, 4), urange(10, 30)));
    send_all(events);
    wait_events(1);

    for (int unsigned position = 0; position < SlotCycles; position++)
      positions.push_back(position);
    positions.shuffle();
    for (int unsigned index = 0; index < 20; index++) begin
      longint unsigned done;
      longint unsigned taken;
      int unsigned position;
      position = positions[index];
      wait_slot_cycle((position + SlotCycles - 1) % SlotCycles);
      reg_write(RegSwap, 32'h1);
      done = apb.last_done;
      if (slot_position(done) != position) fail("swap request missed its slot position");
      reg_read(RegSwap, value);
      if (value !== 32'h1)
        probe_mismatch($sformatf(
                       "SWAP reads %08h two cycles after a request in cycle %0d", value, position));
      taken = done + SwapDelay + (SlotCycles - (position + SwapDelay) % SlotCycles) % SlotCycles;
      do @(posedge clk_i); while (sb.state.pending);
      if (sb.state.swap_taken != taken)
        fail($sformatf("bench took the swap at cycle %0d, expected %0d", sb.state.swap_taken, taken
             ));
      wait_cycles(urange(2, 40));
      reg_read(RegStatus, value);
      if (value[1] !== sb.state.active || value[2] !== 1'b0)
        probe_mismatch($sformatf(
                       "STATUS %08h after the swap of a request in cycle %0d", value, position));
    end
    probe_verdict("the swap positions");
  endtask

  // counter clear between bursts and inside one

  localparam int unsigned StepsEnd = 900;

  function automatic void probe_counter_list(ref logic [ApbAddrW-1:0] addresses[$]);
    for (int unsigned link = 0; link < NumLinks; link++) begin
      for (int unsigned cause = 0; cause < LinkCauses; cause++) begin
        addresses.push_back(CntLinkBase + 16 * link + 4 * cause);
      end
    end
    for (int unsigned mem = 0; mem < NumMems; mem++) begin
      addresses.push_back(CntPortBase + 4 * mem);
      addresses.push_back(CntBudgetBase + 4 * mem);
    end
    for (int unsigned region = 0; region < NumRegions; region++) begin
      for (int unsigned stype = 0; stype < TbNumTypes; stype++) begin
        addresses.push_back(CntPairBase + RegionCounterStride * region + 4 * stype);
        addresses.push_back(CntSeedBufBase + RegionCounterStride * region + 4 * stype);
        addresses.push_back(CntMatchBase + RegionCounterStride * region + 4 * stype);
        addresses.push_back(CntFitBase + RegionCounterStride * region + 4 * stype);
      end
      addresses.push_back(CntGuestBase + 4 * region);
      addresses.push_back(CntMergeBase + 4 * region);
      addresses.push_back(CntDupBase + 4 * region);
      addresses.push_back(CntCapBase + 4 * region);
    end
    addresses.push_back(CntOverflow);
    addresses.push_back(CntUnrouted);
    for (int unsigned stype = 0; stype < TbNumTypes; stype++)
      addresses.push_back(CntGrantBase + 4 * stype);
  endfunction

  // tracks, noise on every layer code and up to three failing links
  function automatic tb_event probe_busy_event();
    tb_event event_item;
    event_item = track_event(urange(20, 40), urange(40, 120));
    repeat (urange(
        0, 3
    )) begin
      event_item.set_fault(urange(0, NumLinks - 1), fault_e'(urange(0, NumFaults - 1)));
    end
    return event_item;
  endfunction

  task automatic test_counter_clear();
    tb_event events[$];
    logic [ApbAddrW-1:0] addresses[$];
    logic [ApbDataW-1:0] value;
    tb_block_state after;
    tb_block_state touching;
    longint unsigned first_start;
    longint unsigned cleared;
    int unsigned first;
    int unsigned records_low;
    int unsigned records_high;
    probe_mismatches = 0;
    apply_reset();
    gen.noise_layer_max = (1 << LayerW) - 1;
    start_run();
    probe_counter_list(addresses);

    // a clear once every step of the first burst is over, after a write of 0 that clears nothing
    repeat (6) events.push_back(probe_busy_event());
    send_all(events);
    wait_links();
    wait_cycles(LatencyCycles + DrainMargin);
    reg_write(RegCounterClear, 32'h0);
    check_counters();
    reg_write(RegCounterClear, 32'hFFFF_FFFE);
    check_counters();
    reg_write(RegCounterClear, 32'h1);
    foreach (addresses[index])
      probe_read(addresses[index], ADDR_COUNTER, '0, "counter after a clear");
    probe_read(CntPageDrop, ADDR_COUNTER, '0, "counter after a clear");
    probe_read(CntReadoutWritten, ADDR_COUNTER, '0, "counter after a clear");

    // a clear at a random cycle of the second burst, each counter then lies between the sums
    // of the events wholly after it and of the events with any step after it
    events.delete();
    repeat (12) events.push_back(probe_busy_event());
    first = sb.state.events_seen;
    send_all(events);
    wait_events(1);
    first_start = sb.state.last_event_start;
    wait_events(urange(2, 7));
    wait_cycles(urange(0, SlotCycles - 1));
    reg_write(RegCounterClear, 32'h1);
    cleared = apb.last_done;
    drain();

    after = new();
    touching = new();
    records_low = 0;
    records_high = 0;
    for (int unsigned index = first; index < sb.state.history.size(); index++) begin
      longint unsigned start;
      start = first_start + SlotCycles * (index - first);
      if (start > cleared) begin
        after.add_increments(sb.state.history[index]);
        records_low++;
      end
      if (start + StepsEnd > cleared) touching.add_increments(sb.state.history[index]);
      if (start + LatencyCycles > cleared) records_high++;
    end
    foreach (addresses[index]) begin
      int unsigned low;
      int unsigned high;
      low  = after.counter(addresses[index]);
      high = touching.counter(addresses[index]);
      reg_read(addresses[index], value);
      if (value < low || value > high)
        probe_mismatch($sformatf(
                       "counter %04h reads %0d after a clear in the burst, expected %0d to %0d",
                       addresses[index],
                       value,
                       low,
                       high
                       ));

      // the bound replaces the exact check at the end of the test
      sb.state.counts[addresses[index]] = value;
    end
    reg_read(CntReadoutWritten, value);
    if (value < records_low || value > records_high)
      probe_mismatch($sformatf(
                     "%0d readout records written after a clear in the burst, expected %0d to %0d",
                     value,
                     records_low,
                     records_high
                     ));
    sb.state.counts[CntReadoutWritten] = value;
    probe_verdict("the counter clear");
  endtask

  // 16-bit counters held at their maximum

  localparam int unsigned CrowdedRegion = 3;
  localparam int unsigned CrowdedPortEvents = 46;
  localparam int unsigned CrowdedUnroutedEvents = 38;

  // every link sends a stub in every cycle, all of them L3 stubs of one region, so 20 of the 24
  // copies of each cycle are refused by the port limit, or all of them on layer codes 6 and 7
  function automatic tb_event probe_crowded_event(bit unrouted);
    tb_event event_item;
    event_item = new(random_tag());
    for (int unsigned link = 0; link < NumLinks; link++) begin
      for (int unsigned at_cycle = 0; at_cycle < SlotCycles; at_cycle++) begin
        int local_phi;
        local_phi = 4000 + 100 * link + at_cycle;
        if (unrouted)
          probe_add(event_item, link, at_cycle, gen.stub_word(
                    NumLayers + link % 2, int'(urange(0, (1 << RadiusW) - 1)),
                    longint'(urange(0, NumRegions * RegionSpan - 1)), srange(-2000, 2000)));
        else probe_add(event_item, link, at_cycle, probe_stub(2, CrowdedRegion, local_phi, 0));
      end
    end
    return event_item;
  endfunction

  task automatic test_counter_saturation();
    tb_event events[$];
    logic [ApbAddrW-1:0] addresses[2];
    probe_mismatches = 0;
    apply_reset();
    start_run();
    repeat (CrowdedPortEvents) events.push_back(probe_crowded_event(1'b0));
    repeat (CrowdedUnroutedEvents) events.push_back(probe_crowded_event(1'b1));
    watchdog = DefaultWatchdog + longint'(events.size()) * SlotCycles;
    send_all(events);
    drain();

    // the model must take both counters past their width, check_counters then reads them all
    addresses = '{CntPortBase + 4 * (MemsPerRegion * CrowdedRegion + mem_of_layer(2, 1'b0)),
                  CntUnrouted};
    foreach (addresses[index]) begin
      if (sb.state.counts[addresses[index]] <= gct_model_pkg::CntMax)
        probe_mismatch($sformatf("stimulus void, counter %04h reaches only %0d in the model",
                                 addresses[index], sb.state.counts[addresses[index]]));
      probe_read(addresses[index], ADDR_COUNTER, gct_model_pkg::CntMax, "saturated counter");
    end
    probe_verdict("the counter saturation");
  endtask
