package tb_pkg;

  import gct_pkg::*;
  import gct_const_pkg::*;
  import gct_model_pkg::*;

  // build under test, chosen by the make variable TB_BUILD
`ifdef GCT_TB_DISPLACED
  localparam build_e TbBuild = BUILD_DISPLACED;
`else
  localparam build_e TbBuild = BUILD_PROMPT;
`endif
  localparam int unsigned TbNumTypes =
      TbBuild == BUILD_DISPLACED ? NumSeedTypesDisplaced : NumSeedTypes;

  typedef int unsigned type_values_t[TbNumTypes];

  // one value per seed type of the build under test
  function automatic type_values_t by_build(int unsigned prompt[NumSeedTypes],
                                            int unsigned displaced[NumSeedTypesDisplaced]);
    type_values_t values;
    foreach (values[stype])
      values[stype] = TbBuild == BUILD_DISPLACED ? displaced[stype] : prompt[stype % NumSeedTypes];
    return values;
  endfunction

  // register map
  localparam logic [ApbAddrW-1:0] RegId = 16'h0000;
  localparam logic [ApbAddrW-1:0] RegBuild = 16'h0004;
  localparam logic [ApbAddrW-1:0] RegCtrl = 16'h0008;
  localparam logic [ApbAddrW-1:0] RegSwap = 16'h000C;
  localparam logic [ApbAddrW-1:0] RegStatus = 16'h0010;
  localparam logic [ApbAddrW-1:0] RegLinkEn = 16'h0014;
  localparam logic [ApbAddrW-1:0] RegAlignCfg = 16'h0018;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 16'h001C;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 16'h0020;
  localparam logic [ApbAddrW-1:0] RegEventCount = 16'h0024;
  localparam logic [ApbAddrW-1:0] RegCounterClear = 16'h0F00;
  localparam logic [ApbAddrW-1:0] RegSpyCtrl = 16'h0030;
  localparam logic [ApbAddrW-1:0] RegSpyTag = 16'h0034;
  localparam logic [ApbAddrW-1:0] RegSpyEvery = 16'h0038;
  localparam logic [ApbAddrW-1:0] RegSpyStatus = 16'h003C;

  localparam logic [ApbDataW-1:0] IdValue = 32'h4743_5446;
  localparam logic [ApbDataW-1:0] BuildValue =
      TbBuild == BUILD_DISPLACED ? BuildRegDisplaced : 32'h0020_0800;
  localparam logic [ApbDataW-1:0] LinkEnReset = 32'h00FF_FFFF;
  localparam logic [ApbDataW-1:0] AlignCfgReset = 32'h0000_040D;

  localparam logic [ApbAddrW-1:0] CntLinkBase = 16'h0100;
  localparam logic [ApbAddrW-1:0] CntPortBase = 16'h0400;
  localparam logic [ApbAddrW-1:0] CntBudgetBase = 16'h0500;
  localparam logic [ApbAddrW-1:0] CntPairBase = 16'h0600;
  localparam logic [ApbAddrW-1:0] CntSeedBufBase = 16'h0800;
  localparam logic [ApbAddrW-1:0] CntMatchBase = 16'h0A00;
  localparam logic [ApbAddrW-1:0] CntFitBase = 16'h0C00;
  localparam logic [ApbAddrW-1:0] CntGuestBase = 16'h0E00;
  localparam logic [ApbAddrW-1:0] CntMergeBase = 16'h0E20;
  localparam logic [ApbAddrW-1:0] CntDupBase = 16'h0E40;
  localparam logic [ApbAddrW-1:0] CntCapBase = 16'h0E60;
  localparam logic [ApbAddrW-1:0] CntOverflow = 16'h0E80;
  localparam logic [ApbAddrW-1:0] CntPageDrop = 16'h0E84;
  localparam logic [ApbAddrW-1:0] CntReadoutDrop = 16'h0E88;
  localparam logic [ApbAddrW-1:0] CntUnrouted = 16'h0E8C;
  localparam logic [ApbAddrW-1:0] CntReadoutWritten = 16'h0E90;
  localparam logic [ApbAddrW-1:0] CntSpySent = 16'h0E94;
  localparam logic [ApbAddrW-1:0] CntSpyBusy = 16'h0E98;
  localparam logic [ApbAddrW-1:0] CntSpySize = 16'h0E9C;
  localparam logic [ApbAddrW-1:0] CntGrantBase = 16'h0F40;
  localparam logic [ApbAddrW-1:0] CntGrantLast = CntGrantBase + 4 * (TbNumTypes - 1);
  localparam longint unsigned GrantCntMax = (longint'(1) << GrantCntW) - 1;
  localparam logic [ApbAddrW-1:0] CounterFirst = 16'h0100;
  localparam logic [ApbAddrW-1:0] CounterLast = 16'h0EFC;
  localparam int unsigned LinkCauses = 3;
  localparam int unsigned RegionCounterStride = 64;

  localparam logic [ApbAddrW-1:0] BankBase = 16'h4000;
  localparam int unsigned BankOffsetW = 13;

  localparam int unsigned IrqAlignLost = 0;
  localparam int unsigned IrqSwapDone = 1;
  localparam int unsigned IrqSwapRefused = 2;
  localparam int unsigned IrqReadoutDrop = 3;
  localparam int unsigned IrqBits = 4;
  localparam int unsigned IrqSpyDrop = 4;

  localparam logic [31:0] CrcPolynomial = 32'h04C1_1DB7;
  localparam logic [31:0] CrcInitial = 32'hFFFF_FFFF;
  localparam int unsigned HeaderBits = 32;
  localparam int unsigned StubBits = 64;
  localparam int unsigned RegionSpan = 1 << PhiLocalW;
  localparam int unsigned LastCycle = SlotCycles - 1;
  localparam int unsigned SwapDelay = 3;

  typedef enum int unsigned {
    SINK_HIGH,
    SINK_RANDOM,
    SINK_STRETCH,
    SINK_LOW,
    SINK_WINDOWS,
    SINK_PERIODIC
  } sink_mode_e;

  // link faults, one bit each
  typedef enum int unsigned {
    FAULT_BAD_CRC,
    FAULT_CORRUPT_LAST,
    FAULT_WRONG_TAG,
    FAULT_NO_HEADER,
    FAULT_NO_TRAILER,
    FAULT_SPURIOUS_HEADER,
    FAULT_SPURIOUS_TRAILER,
    FAULT_STUB_AFTER_TRAILER
  } fault_e;
  localparam int unsigned NumFaults = 8;

  typedef struct packed {
    logic        stub_valid;
    stub_word_t  stub;
    logic        frame_valid;
    logic        frame_kind;
    logic [31:0] frame;
  } link_cycle_t;

  typedef struct {
    int unsigned link;
    int unsigned cycle;
    stub_word_t  word;
  } placed_stub_t;

  typedef struct {
    int unsigned cycle;
    stub_word_t  word;
  } timed_stub_t;

  typedef struct {
    int unsigned cycle;
    logic        kind;
    logic [31:0] word;
  } timed_frame_t;

  function automatic void fail(string what);
    $display("FAIL %s", what);
    $fatal(1, what);
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return $urandom_range(high, low);
  endfunction

  // an in-range value, a sized cast of $urandom handed to a constructor keeps its upper bits
  function automatic logic [TagW-1:0] random_tag();
    return TagW'($urandom_range((1 << TagW) - 1, 0));
  endfunction

  function automatic int srange(int low, int high);
    return low + int'($urandom_range($unsigned(high - low), 0));
  endfunction

  // crc-32, msb first, no reflection, no final inversion
  function automatic logic [31:0] crc_update(logic [31:0] crc, logic [63:0] data,
                                             int unsigned bits);
    /* verilator no_inline_task */
    for (int index = int'(bits) - 1; index >= 0; index--) begin
      logic feedback;
      feedback = crc[31] ^ data[index];
      crc = {crc[30:0], 1'b0};
      if (feedback) crc ^= CrcPolynomial;
    end
    return crc;
  endfunction

  // wait states of an access, -1 where the specification gives none
  function automatic int expected_waits(logic [ApbAddrW-1:0] address);
    /* verilator no_inline_task */
    if (address >= CounterFirst && address <= CntReadoutWritten) return 2;
    if (address >= CntGrantBase && address <= CntGrantLast) return 2;
    if (address <= RegEventCount || address >= BankBase) return 0;
    return -1;
  endfunction

  // tag vote of one cycle
  function automatic logic vote(link_cycle_t line[NumLinks], logic [NumLinks-1:0] enable,
                                int unsigned threshold, output logic [TagW-1:0] tag);
    /* verilator no_inline_task */
    tag = '0;
    for (int unsigned link = 0; link < NumLinks; link++) begin
      int unsigned shared;
      if (!is_header(line[link]) || !enable[link]) continue;
      shared = 0;
      for (int unsigned other = 0; other < NumLinks; other++) begin
        if (enable[other] && is_header(
                line[other]
            ) && line[other].frame[TagW-1:0] == line[link].frame[TagW-1:0])
          shared++;
      end
      if (shared >= threshold) begin
        tag = line[link].frame[TagW-1:0];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // the link ports of one cycle
  function automatic void sample_links(
      input stub_word_t [NumLinks-1:0] stub, input logic [NumLinks-1:0] stub_valid,
      input logic [NumLinks-1:0][31:0] frame, input logic [NumLinks-1:0] frame_valid,
      input logic [NumLinks-1:0] frame_kind, output link_cycle_t line[NumLinks]);
    for (int unsigned link = 0; link < NumLinks; link++) begin
      line[link].stub_valid = stub_valid[link];
      line[link].stub = stub[link];
      line[link].frame_valid = frame_valid[link];
      line[link].frame_kind = frame_kind[link];
      line[link].frame = frame[link];
    end
  endfunction

  // data lines carry noise while their valid is low
  function automatic link_cycle_t idle_cycle();
    /* verilator no_inline_task */
    link_cycle_t value;
    value.stub_valid = 1'b0;
    value.stub = stub_word_t'({$urandom, $urandom});
    value.frame_valid = 1'b0;
    value.frame_kind = 1'($urandom);
    value.frame = $urandom;
    return value;
  endfunction

  function automatic logic is_header(link_cycle_t value);
    /* verilator no_inline_task */
    return value.frame_valid && value.frame_kind == FRAME_HEADER;
  endfunction

  // constant tables, by byte offset within a bank
  function automatic logic const_access(ref const_bank_t bank, input logic [BankOffsetW-1:0] offset,
                                        input logic write, input logic [31:0] wdata,
                                        output logic [31:0] rdata);
    /* verilator no_inline_task */
    int unsigned word;
    int unsigned index;
    int unsigned field;
    word  = int'(offset) / 4;
    rdata = '0;
    if (offset[1:0] != 2'b00) return 1'b0;

    if (offset < 'h18) begin
      if (write) bank.radius[word] = wdata[RadiusW-1:0];
      rdata = 32'(bank.radius[word]);
    end else if (offset == 'h18) begin
      if (write) bank.edge_band = wdata[PhiLocalW-2:0];
      rdata = 32'(bank.edge_band);
    end else if (offset == 'h1C) begin
      if (write) bank.z_band = wdata[ZW-2:0];
      rdata = 32'(bank.z_band);
    end else if (offset == 'h20) begin
      if (write) bank.min_layers = wdata[2:0];
      rdata = 32'(bank.min_layers);
    end else if (offset == 'h24) begin
      if (write) bank.q_chi2_tight = wdata[Chi2W-1:0];
      rdata = 32'(bank.q_chi2_tight);
    end else if (offset == 'h28) begin
      if (write) bank.q_chi2_loose = wdata[Chi2W-1:0];
      rdata = 32'(bank.q_chi2_loose);
    end else if (offset == 'h2C) begin
      if (write) bank.q_hits = wdata[2:0];
      rdata = 32'(bank.q_hits);
    end else if (offset >= 'h40 && offset < 'h40 + 4 * NumSeedTypesMax) begin
      index = (int'(offset) - 'h40) / 4;
      if (write) bank.weight[index] = wdata[WeightW-1:0];
      rdata = 32'(bank.weight[index]);
    end else if (offset >= 'h80 && offset < 'h80 + 32 * NumSeedTypesMax) begin
      index = (int'(offset) - 'h80) / 32;
      field = ((int'(offset) - 'h80) % 32) / 4;
      case (field)
        0: begin
          if (write) bank.pair_dphi[index] = wdata[WindowW-1:0];
          rdata = 32'(bank.pair_dphi[index]);
        end
        1: begin
          if (write) bank.pair_dz[index] = wdata[WindowW-1:0];
          rdata = 32'(bank.pair_dz[index]);
        end
        2: begin
          if (write) bank.gap_base[index] = wdata[GapBaseW-1:0];
          rdata = 32'(bank.gap_base[index]);
        end
        3: begin
          if (write) bank.rinv_max[index] = wdata[CutW-1:0];
          rdata = 32'(bank.rinv_max[index]);
        end
        4: begin
          if (write) bank.z0_max[index] = wdata[CutW-1:0];
          rdata = 32'(bank.z0_max[index]);
        end
        default: return 1'b0;
      endcase
    end else if (offset >= 'h200 && offset < 'h200 + 128 * NumSeedTypesMax) begin
      index = (int'(offset) - 'h200) / 128;
      field = ((int'(offset) - 'h200) % 128) / 4;
      if (write) bank.gap_recip[index][field] = wdata[RecipW-1:0];
      rdata = 32'(bank.gap_recip[index][field]);
    end else if (offset >= 'h800 && offset < 'h800 + 32 * NumSeedTypesMax) begin
      index = (int'(offset) - 'h800) / 32;
      field = ((int'(offset) - 'h800) % 32) / 4;
      if (field >= NumLayers) return 1'b0;
      if (write) bank.win_phi[index][field] = wdata[WindowW-1:0];
      rdata = 32'(bank.win_phi[index][field]);
    end else if (offset >= 'hA00 && offset < 'hA00 + 32 * NumSeedTypesMax) begin
      index = (int'(offset) - 'hA00) / 32;
      field = ((int'(offset) - 'hA00) % 32) / 4;
      if (field >= NumLayers) return 1'b0;
      if (write) bank.win_z[index][field] = wdata[WindowW-1:0];
      rdata = 32'(bank.win_z[index][field]);
    end else if (offset >= 'hC00 && offset < 'hC00 + 64 * NumRegions) begin
      index = (int'(offset) - 'hC00) / 64;
      field = ((int'(offset) - 'hC00) % 64) / 4;
      if (field >= NumSeedTypesMax) return 1'b0;
      if (write) bank.match_quota[index][field] = wdata[MatchQuotaW-1:0];
      rdata = 32'(bank.match_quota[index][field]);
    end else if (offset >= 'hE00 && offset < 'hE00 + 64 * NumRegions) begin
      index = (int'(offset) - 'hE00) / 64;
      field = ((int'(offset) - 'hE00) % 64) / 4;
      if (field >= NumSeedTypesMax) return 1'b0;
      if (write) bank.fit_quota[index][field] = wdata[FitQuotaW-1:0];
      rdata = 32'(bank.fit_quota[index][field]);
    end else if (offset >= 'h1000 && offset < 'h1000 + 4 * NumLayers) begin
      index = (int'(offset) - 'h1000) / 4;
      if (write) bank.var_phi[index] = wdata[CovW-1:0];
      rdata = 32'(bank.var_phi[index]);
    end else if (offset >= 'h1020 && offset < 'h1020 + 4 * NumLayers) begin
      index = (int'(offset) - 'h1020) / 4;
      if (write) bank.var_z[index] = wdata[CovW-1:0];
      rdata = 32'(bank.var_z[index]);
    end else if (offset >= 'h1040 && offset < 'h1040 + 32 * NumSeedTypesMax) begin
      index = (int'(offset) - 'h1040) / 32;
      field = ((int'(offset) - 'h1040) % 32) / 4;
      if (field >= 4) return 1'b0;
      if (write) bank.cov_init[index][field] = wdata[CovW-1:0];
      rdata = 32'(bank.cov_init[index][field]);
    end else if (offset >= 'h1200 && offset < 'h1200 + 4 * NumRegions) begin
      index = (int'(offset) - 'h1200) / 4;
      if (write) bank.region_cap[index] = wdata[RegionCapW-1:0];
      rdata = 32'(bank.region_cap[index]);
    end else if (offset >= 'h1400 && offset < 'h1400 + 4 * FitRecipEntries) begin
      index = (int'(offset) - 'h1400) / 4;
      if (write) bank.fit_recip[index] = wdata[RecipW-1:0];
      rdata = 32'(bank.fit_recip[index]);
    end else begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // tables of the displaced build alone, unmapped in the prompt build
  function automatic logic disp_access(ref disp_bank_t bank, input logic [BankOffsetW-1:0] offset,
                                       input logic write, input logic [31:0] wdata,
                                       output logic [31:0] rdata);
    int unsigned index;
    int unsigned field;
    rdata = '0;
    if (TbBuild != BUILD_DISPLACED || offset[1:0] != 2'b00) return 1'b0;

    if (offset >= 'h80 && offset < 'h80 + 32 * NumSeedTypesMax) begin
      index = (int'(offset) - 'h80) / 32;
      field = ((int'(offset) - 'h80) % 32) / 4;
      if (index < FirstTripletType) return 1'b0;
      case (field)
        5: begin
          if (write) bank.trip_dphi[index] = wdata[WindowW-1:0];
          rdata = 32'(bank.trip_dphi[index]);
        end
        6: begin
          if (write) bank.trip_dz[index] = wdata[WindowW-1:0];
          rdata = 32'(bank.trip_dz[index]);
        end
        7: begin
          if (write) bank.d0_max[index] = wdata[CutW-1:0];
          rdata = 32'(bank.d0_max[index]);
        end
        default: return 1'b0;
      endcase
    end else if (offset >= 'h1040 && offset < 'h1040 + 32 * NumSeedTypesMax) begin
      index = (int'(offset) - 'h1040) / 32;
      if ((int'(offset) - 'h1040) % 32 != 16) return 1'b0;
      if (write) bank.cov_init_d0[index] = wdata[CovW-1:0];
      rdata = 32'(bank.cov_init_d0[index]);
    end else if (offset >= 'h1800 && offset < 'h1800 + 4 * NumLayers) begin
      index = (int'(offset) - 'h1800) / 4;
      if (write) bank.d0_proj[index] = wdata[D0ProjW-1:0];
      rdata = 32'(bank.d0_proj[index]);
    end else if (offset >= 'h1880 && offset < 'h1880 + 32 * NumSeedTypesMax) begin
      index = (int'(offset) - 'h1880) / 32;
      field = ((int'(offset) - 'h1880) % 32) / 4;
      if (index < FirstTripletType) return 1'b0;
      case (field)
        0: begin
          if (write) bank.d0_gain[index] = wdata[TripGainW-1:0];
          rdata = 32'(bank.d0_gain[index]);
        end
        1: begin
          if (write) bank.rinv_corr[index] = wdata[TripGainW-1:0];
          rdata = 32'(bank.rinv_corr[index]);
        end
        2: begin
          if (write) bank.phi0_corr[index] = wdata[TripGainW-1:0];
          rdata = 32'(bank.phi0_corr[index]);
        end
        default: return 1'b0;
      endcase
    end else begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [ApbAddrW-1:0] bank_address(logic bank, int unsigned offset);
    return ApbAddrW'(int'(BankBase) + (int'(bank) << BankOffsetW) + int'(offset));
  endfunction

  // code 4 of the constants check, a full seed buffer never runs short of its region's grants
  function automatic bit weights_fair(const_bank_t bank);
    int unsigned region_grants;
    int unsigned round;
    int unsigned rounds;
    int unsigned rest;
    region_grants = MatchPasses / NumRegions;
    round = 0;
    for (int unsigned stype = 0; stype < TbNumTypes; stype++) round += bank.weight[stype];
    if (TbNumTypes * SeedsPerPass <= region_grants || round == 0) return 1'b1;
    rounds = region_grants / round;
    rest = region_grants - rounds * round;
    for (int unsigned stype = 0; stype < TbNumTypes; stype++) begin
      int unsigned weight;
      weight = bank.weight[stype];
      if (rounds * weight + (weight < rest ? weight : rest) > SeedsPerPass) return 1'b0;
    end
    return 1'b1;
  endfunction

  // default constants of the build under test
  function automatic const_bank_t build_defaults();
    const_bank_t consts;
    disp_bank_t disp;
    if (TbBuild == BUILD_PROMPT) return DefaultConsts;
    displaced_defaults(consts, disp);
    return consts;
  endfunction

  // constants check run on a swap request, 0 when it passes
  function automatic int unsigned const_check(const_bank_t bank);
    /* verilator no_inline_task */
    int unsigned weights;
    int unsigned caps;
    for (int unsigned region = 0; region < NumRegions; region++) begin
      int unsigned quotas;
      quotas = 0;
      for (int unsigned stype = 0; stype < TbNumTypes; stype++) begin
        quotas += bank.fit_quota[region][stype];
      end
      if (quotas > ThreadsPerLane) return 1;
    end
    weights = 0;
    for (int unsigned stype = 0; stype < TbNumTypes; stype++) begin
      if (bank.weight[stype] == 0) return 2;
      weights += bank.weight[stype];
    end
    if (NumRegions * weights > MatchPasses) return 2;
    caps = 0;
    for (int unsigned region = 0; region < NumRegions; region++) caps += bank.region_cap[region];
    if (caps > MaxTracks) return 3;
    if (!weights_fair(bank)) return 4;
    return 0;
  endfunction

  // one event on its way to the output streams
  class tb_expect;
    slot_out out;
    longint unsigned start;
    bit decided;
    bit dropped;
    bit done;
    int unsigned next_word;
    longint unsigned due;
    longint unsigned last_accept;
  endclass

  typedef struct {
    longint unsigned start;
    logic bank;
  } flight_t;

  // readout record of an event, with the page drop applied
  function automatic void expected_record(tb_expect item,
                                          output logic [ReadoutW-1:0] words[ReadoutRecordWords]);
    readout_head_t   head;
    readout_counts_t counts;
    foreach (words[index]) words[index] = item.out.record[index];
    if (!item.dropped) return;

    // a dropped event has no track, cap or overflow counts, so its output flag is clear too
    head = words[0];
    head.count = '0;
    head.flags.output_cap = 1'b0;
    words[0] = head;
    counts = {words[1], words[2], words[3]};
    counts.region_cap = '0;
    counts.overflow = '0;
    counts.page_drop = 1'b1;
    {words[1], words[2], words[3]} = counts;
  endfunction

  // registers, counters, banks and slot timing of the block around the reference model
  class tb_block_state;
    gct_model model;
    int unsigned swap_delay = SwapDelay;
    bit verbose;
    longint unsigned now;

    // register view
    logic run;
    logic [NumLinks-1:0] enable;
    int unsigned threshold;
    int unsigned loss;
    logic [IrqBits-1:0] irq_status;
    logic [IrqBits-1:0] irq_enable;
    logic [31:0] event_count;
    const_bank_t banks[2];
    disp_bank_t disp_banks[2];
    logic active;
    logic pending;
    longint unsigned swap_cycle;
    longint unsigned swap_taken;
    int unsigned check_code;
    int unsigned counts[int unsigned];

    // slot timing
    bit aligned;
    longint unsigned align_cycle;
    int unsigned slot_pos;
    longint unsigned slot_start;
    bit capturing;
    slot_in capture;
    logic [NumLinks-1:0] line_enable[SlotCycles];
    logic slot_valid;
    logic [TagW-1:0] slot_tag;
    int unsigned empty_run;
    flight_t flights[$];
    longint unsigned last_event_start;
    longint unsigned drain_end;
    int unsigned events_seen;
    int unsigned slots_seen;
    tb_expect page_owner[OutPages];
    slot_out history[$];

    function new();
      model = new(TbBuild);
      reset();
    endfunction

    function void reset();
      model.reset();
      banks = model.bank;
      disp_banks = model.disp;
      run = 1'b0;
      enable = LinkEnReset[NumLinks-1:0];
      threshold = AlignCfgReset[4:0];
      loss = AlignCfgReset[11:8];
      irq_status = '0;
      irq_enable = '0;
      event_count = '0;
      active = 1'b0;
      pending = 1'b0;
      check_code = 0;
      counts.delete();
      aligned   = 1'b0;
      capturing = 1'b0;
      empty_run = 0;
      flights.delete();
      drain_end = 0;
      foreach (page_owner[page]) page_owner[page] = null;
    endfunction

    function void add(int unsigned address, int unsigned value);
      if (value == 0) return;
      if (!counts.exists(address)) counts[address] = 0;
      counts[address] = longint'(counts[address]) + value > GrantCntMax ? GrantCntMax :
          counts[address] + value;
    endfunction

    // grant counters are 32 bits wide, the others 16
    function int unsigned counter(int unsigned address);
      if (!counts.exists(address)) return 0;
      if (address >= CntGrantBase && address <= CntGrantLast) return counts[address];
      return counts[address] > CntMax ? CntMax : counts[address];
    endfunction

    function bit bank_in_use(logic bank);
      if (bank == active || pending) return 1'b1;
      foreach (flights[index]) begin
        if (flights[index].bank == bank && now < flights[index].start + WinRelease) return 1'b1;
      end
      return 1'b0;
    endfunction

    function logic [31:0] status();
      logic [31:0] value;
      value = '0;
      value[0] = aligned;
      value[1] = active;
      value[2] = pending;
      value[3] = !bank_in_use(!active);
      value[7:4] = 4'(check_code);
      return value;
    endfunction

    // swap

    function void request_swap();
      int unsigned code;
      if (pending) return;
      code = const_check(banks[!active]);
      if (code != 0) begin
        check_code = code;
        irq_status[IrqSwapRefused] = 1'b1;
        return;
      end
      pending = 1'b1;
      swap_cycle = now;
    endfunction

    function void take_swap();
      active = !active;
      model.swap();
      pending = 1'b0;
      check_code = 0;
      irq_status[IrqSwapDone] = 1'b1;
      swap_taken = now;
      if (verbose) $display("%0d: constants bank %0d active", now, active);
    endfunction

    // a write completing without pslverr, it takes effect from the next cycle
    function void write(logic [ApbAddrW-1:0] address, logic [ApbDataW-1:0] wdata);
      logic [31:0] unused;
      if (address >= BankBase) begin
        logic bank;
        bank = address[BankOffsetW];
        if (!const_access(banks[bank], address[BankOffsetW-1:0], 1'b1, wdata, unused))
          void'(disp_access(disp_banks[bank], address[BankOffsetW-1:0], 1'b1, wdata, unused));
        model.set_const(bank, banks[bank]);
        model.set_disp(bank, disp_banks[bank]);
        return;
      end
      case (address)
        RegCtrl: run = wdata[0];
        RegSwap: if (wdata[0]) request_swap();
        RegLinkEn: enable = wdata[NumLinks-1:0];
        RegAlignCfg: begin
          threshold = wdata[4:0];
          loss = wdata[11:8];
        end
        RegIrqStatus: irq_status &= ~wdata[IrqBits-1:0];
        RegIrqEnable: irq_enable = wdata[IrqBits-1:0];
        RegCounterClear: if (wdata[0]) counts.delete();
        default: ;
      endcase
    endfunction

    // slots

    function void start_slot(link_cycle_t line[NumLinks]);
      flight_t flight;
      if (pending && now >= swap_cycle + swap_delay) take_swap();
      capture = new();
      capture.enable = enable;
      capture.threshold = threshold;
      slot_start = now;
      capturing = 1'b1;
      slot_valid = vote(line, enable, threshold, slot_tag);
      if (slot_valid) begin
        flight.start = now;
        flight.bank  = active;
        flights.push_back(flight);
      end
    endfunction

    function void capture_cycle(link_cycle_t line[NumLinks]);
      line_enable[slot_pos] = enable;
      for (int unsigned link = 0; link < NumLinks; link++) begin
        capture.stub_valid[link][slot_pos] = line[link].stub_valid;
        capture.stub[link][slot_pos] = line[link].stub;
        capture.frame_valid[link][slot_pos] = line[link].frame_valid;
        capture.frame_kind[link][slot_pos] = line[link].frame_kind;
        capture.frame[link][slot_pos] = line[link].frame;
      end
    endfunction

    function void add_increments(slot_out out);
      for (int unsigned link = 0; link < NumLinks; link++) begin
        for (int unsigned cause = 0; cause < LinkCauses; cause++) begin
          add(CntLinkBase + 16 * link + 4 * cause, out.link_fail[link][cause]);
        end
      end
      for (int unsigned mem = 0; mem < NumMems; mem++) begin
        add(CntPortBase + 4 * mem, out.port_trunc[mem]);
        add(CntBudgetBase + 4 * mem, out.budget_trunc[mem]);
      end
      for (int unsigned region = 0; region < NumRegions; region++) begin
        for (int unsigned stype = 0; stype < TypeSlots; stype++) begin
          add(CntPairBase + RegionCounterStride * region + 4 * stype,
              out.pair_trunc[region][stype]);
          add(CntSeedBufBase + RegionCounterStride * region + 4 * stype,
              out.sbuf_trunc[region][stype]);
          add(CntMatchBase + RegionCounterStride * region + 4 * stype,
              out.match_trunc[region][stype]);
          add(CntFitBase + RegionCounterStride * region + 4 * stype, out.fit_trunc[region][stype]);
        end
        add(CntGuestBase + 4 * region, out.guests[region]);
        add(CntMergeBase + 4 * region, out.merges[region]);
        add(CntDupBase + 4 * region, out.dup_removed[region]);
        add(CntCapBase + 4 * region, out.region_cap[region]);
      end
      add(CntOverflow, out.overflow);
      add(CntUnrouted, out.unrouted);
      foreach (out.grants[grant]) add(CntGrantBase + 4 * (out.grants[grant] % TbNumTypes), 1);
    endfunction

    function tb_expect finish_slot();
      slot_out  out;
      tb_expect item;
      capturing = 1'b0;
      slots_seen++;
      out = model.run_slot(capture);
      if (out.valid != slot_valid || (slot_valid && out.tag != slot_tag))
        fail($sformatf(
             "slot at cycle %0d: model vote %0d tag %03h, bench vote %0d tag %03h",
             slot_start,
             out.valid,
             out.tag,
             slot_valid,
             slot_tag
             ));
      if (!out.valid) begin
        empty_run++;
        if (empty_run >= loss) irq_status[IrqAlignLost] = 1'b1;
        return null;
      end
      empty_run = 0;
      event_count++;
      events_seen++;
      last_event_start = slot_start;
      drain_end = slot_start + WinEmit;
      add_increments(out);
      history.push_back(out);
      item = new();
      item.out = out;
      item.start = slot_start;
      if (verbose)
        $display(
            "%0d: event %0d tag %03h from cycle %0d, %0d tracks, link errors %06h, guests %0d",
            now,
            out.number,
            out.tag,
            slot_start,
            out.words.size() - 1,
            out.link_err,
            out.guests.sum()
        );
      return item;
    endfunction

    // one live cycle of the link ports, returns the event whose slot ends in it
    function tb_expect step(link_cycle_t line[NumLinks]);
      while (flights.size() > 0 && now >= flights[0].start + WinRelease) void'(flights.pop_front());
      if (pending && !aligned && now >= swap_cycle + swap_delay) take_swap();

      if (aligned) begin
        slot_pos = (slot_pos + 1) % SlotCycles;
        if (slot_pos == 0) begin
          if (run) start_slot(line);
          else aligned = 1'b0;
        end
      end else if (run && flights.size() == 0 && now > drain_end) begin
        logic [TagW-1:0] tag;
        if (vote(line, enable, threshold, tag)) begin
          aligned = 1'b1;
          align_cycle = now;
          slot_pos = 0;
          empty_run = 0;
          model.align();
          if (verbose) $display("%0d: aligned on tag %03h", now, tag);
          start_slot(line);
        end
      end
      if (!capturing) return null;
      capture_cycle(line);
      if (slot_pos != LastCycle) return null;
      return finish_slot();
    endfunction

    // the cap and overflow counts of an event dropped by the page rule, taken back
    function void remove_output_counts(slot_out out);
      for (int unsigned region = 0; region < NumRegions; region++) begin
        take_back(CntCapBase + 4 * region, out.region_cap[region]);
      end
      take_back(CntOverflow, out.overflow);
    endfunction

    // nothing is taken back from a counter cleared after the increment
    function void take_back(int unsigned address, int unsigned value);
      if (counts.exists(address) && counts[address] >= value) counts[address] -= value;
    endfunction

    // output pages at the formatter window start, a dropped event leaves the queue
    function void decide_pages(ref tb_expect waiting[$], input tb_expect freed = null);
      for (int index = 0; index < waiting.size(); index++) begin
        tb_expect item;
        tb_expect owner;
        int unsigned page;
        item = waiting[index];
        if (item.decided || now < item.start + WinFormat) continue;
        page = item.out.number % OutPages;
        owner = page_owner[page];
        item.decided = 1'b1;
        if (owner != null && !owner.done && owner != freed) begin
          item.dropped = 1'b1;
          add(CntPageDrop, 1);
          remove_output_counts(item.out);
          if (verbose)
            $display("%0d: event %0d dropped, page %0d busy", now, item.out.number, page);
          waiting.delete(index);
          index--;
        end else begin
          page_owner[page] = item;
        end
      end
    endfunction
  endclass

  // what one link carries in one span of cycles
  class tb_link_frame;
    int unsigned span = SlotCycles;
    bit header;
    int unsigned header_cycle;
    logic [31:0] header_word;
    bit trailer;
    int unsigned trailer_cycle;
    bit bad_crc;
    bit corrupt_last;
    int extra_header_cycle = -1;
    int extra_trailer_cycle = -1;
    timed_stub_t stubs[$];
    int late_stub_cycle = -1;
    stub_word_t late_stub;
    timed_frame_t extra_frames[$];

    function new(int unsigned span = SlotCycles);
      this.span = span;
    endfunction

    // cycle by cycle, with the crc taken over the cycle 0 header and the stubs up to the trailer
    function void expand(ref link_cycle_t line[$]);
      logic [31:0] crc;
      int last;
      int unsigned first;

      first = line.size();
      for (int unsigned cycle = 0; cycle < span; cycle++) line.push_back(idle_cycle());
      crc = CrcInitial;

      if (header) begin
        line[first+header_cycle].frame_valid = 1'b1;
        line[first+header_cycle].frame_kind = FRAME_HEADER;
        line[first+header_cycle].frame = header_word;
        if (header_cycle == 0) crc = crc_update(crc, 64'(header_word), HeaderBits);
      end

      last = -1;
      foreach (stubs[index]) begin
        int unsigned cycle;
        cycle = stubs[index].cycle;
        line[first+cycle].stub_valid = 1'b1;
        line[first+cycle].stub = stubs[index].word;
        if (cycle <= trailer_cycle) begin
          crc  = crc_update(crc, stubs[index].word, StubBits);
          last = int'(cycle);
        end
      end

      // the flip lands after the crc is taken, so the trailer no longer matches
      if (corrupt_last && last >= 0)
        line[first+last].stub.module_id[0] = ~line[first+last].stub.module_id[0];
      if (bad_crc) crc[0] = ~crc[0];

      if (trailer) begin
        line[first+trailer_cycle].frame_valid = 1'b1;
        line[first+trailer_cycle].frame_kind = FRAME_TRAILER;
        line[first+trailer_cycle].frame = crc;
      end
      if (extra_header_cycle >= 0) begin
        line[first+extra_header_cycle].frame_valid = 1'b1;
        line[first+extra_header_cycle].frame_kind = FRAME_HEADER;
        line[first+extra_header_cycle].frame = header_word;
      end
      if (extra_trailer_cycle >= 0) begin
        line[first+extra_trailer_cycle].frame_valid = 1'b1;
        line[first+extra_trailer_cycle].frame_kind = FRAME_TRAILER;
        line[first+extra_trailer_cycle].frame = crc;
      end
      if (late_stub_cycle >= 0) begin
        line[first+late_stub_cycle].stub_valid = 1'b1;
        line[first+late_stub_cycle].stub = late_stub;
      end
      foreach (extra_frames[index]) begin
        line[first+extra_frames[index].cycle].frame_valid = 1'b1;
        line[first+extra_frames[index].cycle].frame_kind = extra_frames[index].kind;
        line[first+extra_frames[index].cycle].frame = extra_frames[index].word;
      end
    endfunction
  endclass

  // one apb transfer, filled in by the master
  class tb_apb_request;
    logic write;
    logic [ApbAddrW-1:0] address;
    logic [ApbDataW-1:0] wdata;
    logic [ApbDataW-1:0] rdata;
    logic error;
    int unsigned waits;
    longint unsigned done_cycle;
    event finished;
  endclass

  // one event as the links will carry it
  class tb_event;
    bit empty;
    logic [TagW-1:0] tag;
    placed_stub_t stubs[$];
    bit used[NumLinks][SlotCycles];
    int unsigned load[NumLinks];
    bit [NumFaults-1:0] faults[NumLinks];
    int unsigned trailer_delay[NumLinks];
    logic [31:TagW] header_upper[NumLinks];
    logic [TagW-1:0] link_tag[NumLinks];
    bit [NumLinks-1:0] tag_override;
    bit [NumLinks-1:0] silent;
    timed_frame_t extra_frames[NumLinks][$];
    int place_cycle = -1;
    string name;

    function new(logic [TagW-1:0] tag = '0, bit empty = 1'b0);
      this.tag   = tag;
      this.empty = empty;
      foreach (header_upper[link]) header_upper[link] = '0;
    endfunction

    function bit add_stub(int unsigned link, int unsigned cycle, stub_word_t word);
      placed_stub_t item;
      if (link >= NumLinks || cycle >= SlotCycles || used[link][cycle]) return 1'b0;
      item.link  = link;
      item.cycle = cycle;
      item.word  = word;
      stubs.push_back(item);
      used[link][cycle] = 1'b1;
      load[link]++;
      return 1'b1;
    endfunction

    // place on a random free link and cycle, only in place_cycle when that is set
    function bit place(stub_word_t word);
      int unsigned free;
      int unsigned pick;
      free = 0;
      for (int unsigned link = 0; link < NumLinks; link++) begin
        for (int unsigned cycle = 0; cycle < SlotCycles; cycle++) begin
          if (!used[link][cycle] && (place_cycle < 0 || cycle == place_cycle)) free++;
        end
      end
      if (free == 0) return 1'b0;
      pick = urange(0, free - 1);
      for (int unsigned link = 0; link < NumLinks; link++) begin
        for (int unsigned cycle = 0; cycle < SlotCycles; cycle++) begin
          if (used[link][cycle] || (place_cycle >= 0 && cycle != place_cycle)) continue;
          if (pick == 0) return add_stub(link, cycle, word);
          pick--;
        end
      end
      return 1'b0;
    endfunction

    // push the stubs of a link from a cycle on later by a number of idle cycles
    function void insert_idle(int unsigned link, int unsigned at_cycle, int unsigned count);
      int unsigned last;
      last = 0;
      foreach (stubs[index]) begin
        if (stubs[index].link == link && stubs[index].cycle > last) last = stubs[index].cycle;
      end
      if (last + count > LastCycle) count = LastCycle - last;
      if (count == 0) return;
      for (int unsigned cycle = 0; cycle < SlotCycles; cycle++) used[link][cycle] = 1'b0;
      foreach (stubs[index]) begin
        if (stubs[index].link != link) continue;
        if (stubs[index].cycle >= at_cycle) stubs[index].cycle += count;
        used[link][stubs[index].cycle] = 1'b1;
      end
    endfunction

    function void set_fault(int unsigned link, fault_e fault);
      faults[link][fault] = 1'b1;
    endfunction

    function tb_link_frame frame_of(int unsigned link);
      tb_link_frame frame;
      logic [TagW-1:0] link_tag_value;
      int last;
      int unsigned count;

      frame = new(SlotCycles);
      if (empty || silent[link]) return frame;
      frame.extra_frames = extra_frames[link];

      for (int unsigned cycle = 0; cycle < SlotCycles; cycle++) begin
        foreach (stubs[index]) begin
          timed_stub_t item;
          if (stubs[index].link != link || stubs[index].cycle != cycle) continue;
          item.cycle = cycle;
          item.word  = stubs[index].word;
          frame.stubs.push_back(item);
        end
      end
      count = frame.stubs.size();
      last = count > 0 ? int'(frame.stubs[count-1].cycle) : 0;

      link_tag_value = tag_override[link] ? this.link_tag[link] : tag;
      if (faults[link][FAULT_WRONG_TAG]) link_tag_value = link_tag_value ^ TagW'(1);
      frame.header = !faults[link][FAULT_NO_HEADER];
      frame.header_cycle = 0;
      frame.header_word = {header_upper[link], link_tag_value};

      frame.trailer = !faults[link][FAULT_NO_TRAILER];
      frame.trailer_cycle = (last < 1 ? 1 : last) + trailer_delay[link];
      if (frame.trailer_cycle > LastCycle) frame.trailer_cycle = LastCycle;
      if (faults[link][FAULT_STUB_AFTER_TRAILER]) begin
        if (last >= 2) begin
          frame.trailer_cycle = last - 1;
        end else begin
          frame.trailer_cycle = 1;
          frame.late_stub_cycle = LastCycle;
          frame.late_stub = stub_word_t'({$urandom, $urandom});
        end
      end
      frame.bad_crc = faults[link][FAULT_BAD_CRC];
      frame.corrupt_last = faults[link][FAULT_CORRUPT_LAST];
      if (faults[link][FAULT_SPURIOUS_HEADER])
        frame.extra_header_cycle = frame.trailer_cycle == 1 ? 2 : 1;
      if (faults[link][FAULT_SPURIOUS_TRAILER])
        frame.extra_trailer_cycle = frame.trailer_cycle == LastCycle ? 1 : LastCycle;
      return frame;
    endfunction
  endclass

  // helix-like chains and noise
  class tb_gen;
    // spread of projected stubs, about one resolution in phi and pixel z, half a strip in strip z
    localparam int PhiJitter = 1;
    localparam int PixelZJitter = 4;
    localparam int StripZJitter = 100;
    localparam int unsigned FirstStripLayer = 3;
    const_bank_t consts = DefaultConsts;
    int unsigned noise_layer_max = NumLayers - 1;
    int unsigned tracks_made;

    function real radius(int unsigned layer);
      return real'(consts.radius[layer]);
    endfunction

    function stub_word_t stub_word(int unsigned layer, int r, longint phi, int z);
      stub_word_t word;
      word.module_id = ModuleW'($urandom);
      word.layer = LayerW'(layer);
      word.r = RadiusW'(r);
      word.phi = PhiW'(phi);
      word.z = ZW'(z);
      word.bend = BendW'(srange(-16, 15));
      word.spare = 4'($urandom);
      return word;
    endfunction

    // side 0 keeps the chain inside the region, -1 and +1 keep it in the lower or upper edge band,
    // a central chain has its L1 and L2 stubs inside the z band, so both halves seed it
    // layers selects the layers that get a stub, exact_z leaves z without jitter, and a crossing
    // chain has its L1 stub below the z band and its L2 stub above it
    function bit add_track(tb_event event_item, int unsigned stype, int region = -1, int side = 0,
                           real slope_limit = 2.5, bit drop_layer = 1'b0, bit central = 1'b0,
                           logic [NumLayers-1:0] layers = '1, bit exact_z = 1'b0,
                           bit crossing = 1'b0);
      real slope;
      real local_phi;
      real low;
      real high;
      real z_center;
      real z_slope;
      real z_inner;
      int unsigned band;
      int unsigned skip;
      bit ok;

      band = consts.edge_band;
      if (region < 0) region = int'(urange(0, NumRegions - 1));
      case (side)
        -1: begin
          low  = 16.0;
          high = real'(band) - 16.0;
        end
        1: begin
          low  = real'(RegionSpan - band) + 16.0;
          high = real'(RegionSpan) - 16.0;
        end
        default: begin
          low  = real'(band) + 64.0;
          high = real'(RegionSpan - band) - 64.0;
        end
      endcase
      if (side != 0 && slope_limit > 0.4) slope_limit = 0.4;

      ok = 1'b0;
      for (int attempt = 0; attempt < 1000 && !ok; attempt++) begin
        slope = (real'(urange(0, 20000)) / 10000.0 - 1.0) * slope_limit;
        local_phi = low + real'(urange(0, 100000)) / 100000.0 * (high - low);
        ok = 1'b1;
        for (int unsigned layer = 0; layer < NumLayers; layer++) begin
          real value;
          value = local_phi + slope * (radius(layer) - radius(0));
          if (value < low || value > high) ok = 1'b0;
        end
      end
      if (!ok) return 1'b0;

      // z side follows the half of the seed type
      ok = 1'b0;
      if (central) begin
        int  z_limit;
        real z_outer;
        z_limit = int'(consts.z_band) - 24;
        z_inner = real'(srange(-z_limit, z_limit));
        z_outer = real'(srange(-z_limit, z_limit));
        z_slope = (z_outer - z_inner) / (radius(1) - radius(0));
        z_center = z_inner - z_slope * radius(0);
        ok = 1'b1;
      end else if (crossing) begin
        z_inner = -(real'(consts.z_band) + 24.0 + real'(urange(0, 100)));
        z_slope = (real'(consts.z_band) + 24.0 + real'(urange(0, 100)) - z_inner) /
            (radius(1) - radius(0));
        z_center = z_inner - z_slope * radius(0);
        ok = 1'b1;
      end
      for (int attempt = 0; attempt < 1000 && !ok; attempt++) begin
        z_center = real'(srange(-600, 600));
        z_inner  = real'(urange(consts.z_band + 24, consts.z_band + 1600));
        if (SeedLayers[stype].half == HalfMinus) z_inner = -z_inner;
        z_slope = (z_inner - z_center) / radius(0);
        ok = z_slope < 6.0 && z_slope > -6.0;
        for (int unsigned layer = 0; layer < 2; layer++) begin
          real value;
          value = z_center + z_slope * radius(layer);
          if (SeedLayers[stype].half == HalfMinus && value > -real'(consts.z_band) - 16.0)
            ok = 1'b0;
          if (SeedLayers[stype].half == HalfPlus && value < real'(consts.z_band) + 16.0) ok = 1'b0;
        end
      end
      if (!ok) return 1'b0;

      skip = drop_layer ? urange(2, NumLayers - 1) : NumLayers;
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        longint phi;
        int z;
        int phi_jitter;
        int z_jitter;
        if (layer == skip || !layers[layer]) continue;
        phi_jitter = 0;
        z_jitter   = 0;
        if (layer >= 2 && exact_z) begin
          phi_jitter = srange(-PhiJitter, PhiJitter);
        end else if (layer >= 2) begin
          phi_jitter = srange(-PhiJitter, PhiJitter);
          z_jitter = layer < FirstStripLayer ? srange(-PixelZJitter, PixelZJitter) :
              srange(-StripZJitter, StripZJitter);
        end
        phi = longint'(region) * RegionSpan + longint
            '($rtoi($floor(local_phi + slope * (radius(layer) - radius(0)) + 0.5))) + phi_jitter;
        if (phi < 0) phi += NumRegions * RegionSpan;
        phi = phi % (NumRegions * RegionSpan);
        z   = $rtoi($floor(z_center + z_slope * radius(layer) + 0.5)) + z_jitter;
        if (!event_item.place(stub_word(layer, int'(consts.radius[layer]), phi, z))) return 1'b0;
      end
      tracks_made++;
      return 1'b1;
    endfunction

    // a chain whose lowest seeding type is stype, the layers that would give a lower type a pair
    // are left out, and z is exact, because a pair with a strip stub projects z too coarsely for
    // the pixel windows, so its candidate would keep a hit mask of its own
    function bit add_typed_track(tb_event event_item, int unsigned stype, int region = -1,
                                 int side = 0);
      case (stype)
        0, 1: return add_track(event_item, stype, region, side);
        2, 3: return add_track(event_item, stype, region, side, 2.5, 1'b0, 1'b0, 6'b111110, 1'b1);
        4: return add_track(event_item, stype, region, side, 2.5, 1'b0, 1'b0, 6'b111100, 1'b1);
        5: return add_track(event_item, stype, region, side, 2.5, 1'b0, 1'b0, 6'b111010, 1'b1);
        6: return add_track(event_item, stype, region, side, 2.5, 1'b0, 1'b0, 6'b110101, 1'b1);
        default:
        return add_track(event_item, stype, region, side, 2.5, 1'b0, 1'b0, 6'b101011, 1'b1, 1'b1);
      endcase
    endfunction

    function bit add_central_track(tb_event event_item, int region = -1);
      return add_track(event_item, 0, region, 0, 2.5, 1'b0, 1'b1);
    endfunction

    function stub_word_t noise_word();
      int unsigned layer;
      int r;
      layer = urange(0, noise_layer_max);
      r = layer < NumLayers ? int'(consts.radius[layer]) + srange(-8, 8) : int'(urange(0, 4095));
      return stub_word(
          layer, r, longint'($urandom_range(NumRegions * RegionSpan - 1, 0)), srange(-6000, 6000)
      );
    endfunction

    function void add_noise(tb_event event_item, int unsigned count);
      repeat (count) void'(event_item.place(noise_word()));
    endfunction

    // every link carries 72 stubs
    function void fill_links(tb_event event_item);
      for (int unsigned link = 0; link < NumLinks; link++) begin
        for (int unsigned cycle = 0; cycle < SlotCycles; cycle++) begin
          if (!event_item.used[link][cycle]) void'(event_item.add_stub(link, cycle, noise_word()));
        end
      end
    endfunction

    function tb_event track_event(int unsigned tracks, int unsigned noise);
      tb_event event_item;
      event_item = new(random_tag());
      repeat (tracks) void'(add_track(event_item, urange(0, TbNumTypes - 1)));
      add_noise(event_item, noise);
      return event_item;
    endfunction
  endclass

  // the reference model's result for one event on its own, used to choose a stimulus before it is sent
  function automatic slot_out preview_event(tb_event event_item, const_bank_t bank,
                                            bit with_disp = 1'b0, disp_bank_t disp = '0);
    gct_model model;
    slot_in in;
    model = new(TbBuild);
    model.set_const(1'b0, bank);
    model.set_const(1'b1, bank);
    if (with_disp) begin
      model.set_disp(1'b0, disp);
      model.set_disp(1'b1, disp);
    end
    in = new();
    in.enable = LinkEnReset[NumLinks-1:0];
    in.threshold = AlignCfgReset[4:0];
    for (int unsigned link = 0; link < NumLinks; link++) begin
      link_cycle_t line[$];
      event_item.frame_of(link).expand(line);
      for (int unsigned cycle = 0; cycle < SlotCycles; cycle++) begin
        in.stub_valid[link][cycle] = line[cycle].stub_valid;
        in.stub[link][cycle] = line[cycle].stub;
        in.frame_valid[link][cycle] = line[cycle].frame_valid;
        in.frame_kind[link][cycle] = line[cycle].frame_kind;
        in.frame[link][cycle] = line[cycle].frame;
      end
    end
    return model.run_slot(in);
  endfunction

  // stub files: "event <tag>", "stub <link> <cycle> <word>", "end", "empty"
  function automatic void read_cases(string path, ref tb_event events[$]);
    int file;
    int line_number;
    string line;
    tb_event current;

    file = $fopen(path, "r");
    if (file == 0) fail($sformatf("cannot open %s", path));
    line_number = 0;
    current = null;
    while ($fgets(
        line, file
    ) > 0) begin
      string keyword;
      int link;
      int cycle;
      logic [63:0] word;
      logic [31:0] tag;
      line_number++;
      keyword = "";
      void'($sscanf(line, "%s", keyword));
      if (keyword == "" || keyword.getc(0) == "#") continue;
      if (keyword == "event") begin
        if (current != null || $sscanf(line, "event %h", tag) != 1)
          fail($sformatf("%s:%0d: bad event line", path, line_number));
        current = new(tag[TagW-1:0]);
      end else if (keyword == "stub") begin
        bit ok;
        ok = current != null && $sscanf(line, "stub %d %d %h", link, cycle, word) == 3;
        ok = ok && link >= 0 && cycle >= 0 && current.add_stub(link, cycle, word);
        if (!ok) fail($sformatf("%s:%0d: bad stub line", path, line_number));
      end else if (keyword == "end") begin
        if (current == null) fail($sformatf("%s:%0d: end without event", path, line_number));
        events.push_back(current);
        current = null;
      end else if (keyword == "empty") begin
        if (current != null) fail($sformatf("%s:%0d: empty inside an event", path, line_number));
        current = new('0, 1'b1);
        events.push_back(current);
        current = null;
      end else begin
        fail($sformatf("%s:%0d: unknown line", path, line_number));
      end
    end
    if (current != null) fail($sformatf("%s: event without end", path));
    $fclose(file);
  endfunction

  function automatic void write_cases(string path, tb_event events[$]);
    int file;
    file = $fopen(path, "w");
    if (file == 0) fail($sformatf("cannot open %s", path));
    foreach (events[index]) begin
      if (events[index].empty) begin
        $fdisplay(file, "empty");
        continue;
      end
      $fdisplay(file, "event %03h", events[index].tag);
      for (int unsigned cycle = 0; cycle < SlotCycles; cycle++) begin
        foreach (events[index].stubs[item]) begin
          if (events[index].stubs[item].cycle != cycle) continue;
          $fdisplay(file, "stub %0d %0d %016h", events[index].stubs[item].link, cycle,
                    events[index].stubs[item].word);
        end
      end
      $fdisplay(file, "end");
    end
    $fclose(file);
  endfunction

  // frames waiting for each link driver
  tb_link_frame link_queue[NumLinks][$];
  int unsigned link_epoch;

  function automatic bit links_idle();
    foreach (link_queue[link]) if (link_queue[link].size() > 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void flush_links();
    foreach (link_queue[link]) link_queue[link].delete();
    link_epoch++;
  endfunction

endpackage
