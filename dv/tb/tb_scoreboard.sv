`include "gct_assert.svh"

module tb_scoreboard
  import gct_pkg::*;
  import gct_const_pkg::*;
  import gct_model_pkg::*;
  import tb_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input stub_word_t [NumLinks-1:0]       link_stub_i,
    input logic       [NumLinks-1:0]       link_stub_valid_i,
    input logic       [NumLinks-1:0][31:0] link_frame_i,
    input logic       [NumLinks-1:0]       link_frame_valid_i,
    input logic       [NumLinks-1:0]       link_frame_kind_i,
    input logic                            trk_tvalid_i,
    input logic                            trk_tready_i,
    input logic       [  TrackW-1:0]       trk_tdata_i,
    input logic                            trk_tlast_i,
    input logic                            ro_tvalid_i,
    input logic                            ro_tready_i,
    input logic       [ReadoutW-1:0]       ro_tdata_i,
    input logic                            ro_tlast_i,
    input logic                            psel_i,
    input logic                            penable_i,
    input logic                            pwrite_i,
    input logic       [ApbAddrW-1:0]       paddr_i,
    input logic       [ApbDataW-1:0]       pwdata_i,
    input logic       [ApbDataW-1:0]       prdata_i,
    input logic                            pready_i,
    input logic                            pslverr_i,
    input logic                            irq_i
);

  localparam int unsigned ResetCycles = 2;
  localparam int unsigned PowerUpCycles = 2;
  localparam int unsigned SwapDelay = 3;
  localparam int unsigned CountMax = (1 << CntW) - 1;
  localparam int unsigned TypeSlots = RegionCounterStride / 4;
  // track word bits that do not depend on the fit, the hit mask, canonical id, d0 and spare
  localparam logic [TrackW-1:0] FitFreeMask = {
    {(TrackW - 40) {1'b0}}, {NumLayers{1'b1}}, {QualW{1'b0}}, {31{1'b1}}
  };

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

  gct_model model;

  // register view
  logic run;
  logic [NumLinks-1:0] enable;
  int unsigned threshold;
  int unsigned loss;
  logic [IrqBits-1:0] irq_status;
  logic [IrqBits-1:0] irq_enable;
  logic [31:0] event_count;
  const_bank_t banks[2];
  logic active;
  logic pending;
  longint unsigned swap_cycle;
  int unsigned check_code;

  // slot timing
  longint unsigned count;
  longint unsigned now;
  int unsigned reset_left;
  bit live;
  bit aligned;
  longint unsigned align_cycle;
  int unsigned slot_pos;
  longint unsigned slot_start;
  bit capturing;
  slot_in capture;
  logic slot_valid;
  logic [TagW-1:0] slot_tag;
  int unsigned empty_run;
  flight_t flights[$];
  longint unsigned last_event_start;
  int unsigned events_seen;
  int unsigned slots_seen;

  // streams
  tb_expect track_queue[$];
  tb_expect page_owner[OutPages];
  longint unsigned last_accept;
  bit any_accept;
  bit on_time_check;
  tb_expect record_queue[$];
  logic [ReadoutW-1:0] record_words[$];
  longint unsigned readout_accepts[$];
  int unsigned records_written;
  longint unsigned last_readout;
  bit verbose;
  logic [TrackW-1:0] track_mask;

  int unsigned counts[int unsigned];

  initial begin
    model = new();
    verbose = $test$plusargs("VERBOSE");
    track_mask = '1;
    if ($test$plusargs("NO_FIT_CHECK")) track_mask = FitFreeMask;
    reset_all();
  end

  function automatic void reset_all();
    model.reset();
    banks[0] = DefaultConsts;
    banks[1] = DefaultConsts;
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
    aligned = 1'b0;
    capturing = 1'b0;
    empty_run = 0;
    flights.delete();
    track_queue.delete();
    foreach (page_owner[page]) page_owner[page] = null;
    any_accept = 1'b0;
    record_queue.delete();
    record_words.delete();
    readout_accepts.delete();
    records_written = 0;
    counts.delete();
  endfunction

  function automatic void add(int unsigned address, int unsigned value);
    if (value == 0) return;
    if (!counts.exists(address)) counts[address] = 0;
    counts[address] += value;
  endfunction

  function automatic int unsigned expected_counter(int unsigned address);
    if (!counts.exists(address)) return 0;
    return counts[address] > CountMax ? CountMax : counts[address];
  endfunction

  function automatic void clear_counters();
    counts.delete();
  endfunction

  function automatic bit bank_in_use(logic bank);
    if (bank == active) return 1'b1;
    if (pending) return 1'b1;
    foreach (flights[index]) begin
      if (flights[index].bank == bank && now < flights[index].start + WinRelease) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [31:0] expected_status();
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

  function automatic void request_swap();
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

  function automatic void take_swap();
    active = !active;
    model.swap();
    pending = 1'b0;
    check_code = 0;
    irq_status[IrqSwapDone] = 1'b1;
    if (verbose) $display("%0d: constants bank %0d active", now, active);
  endfunction

  // apb writes take effect after the completing cycle

  function automatic void apply_write(logic [ApbAddrW-1:0] address, logic [ApbDataW-1:0] wdata);
    logic [31:0] unused;
    if (address >= BankBase) begin
      logic bank;
      bank = address[BankOffsetW];
      void'(const_access(banks[bank], address[BankOffsetW-1:0], 1'b1, wdata, unused));
      model.set_const(bank, banks[bank]);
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
      RegCounterClear: if (wdata[0]) clear_counters();
      default: ;
    endcase
  endfunction

  // slots

  function automatic void start_slot(link_cycle_t line[NumLinks]);
    flight_t flight;
    if (pending && now >= swap_cycle + SwapDelay) take_swap();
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

  function automatic void capture_cycle(link_cycle_t line[NumLinks]);
    for (int unsigned link = 0; link < NumLinks; link++) begin
      capture.stub_valid[link][slot_pos] = line[link].stub_valid;
      capture.stub[link][slot_pos] = line[link].stub;
      capture.frame_valid[link][slot_pos] = line[link].frame_valid;
      capture.frame_kind[link][slot_pos] = line[link].frame_kind;
      capture.frame[link][slot_pos] = line[link].frame;
    end
  endfunction

  function automatic void add_increments(slot_out out);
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
        add(CntPairBase + RegionCounterStride * region + 4 * stype, out.pair_trunc[region][stype]);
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
  endfunction

  function automatic void finish_slot();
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
      return;
    end
    empty_run = 0;
    event_count++;
    events_seen++;
    last_event_start = slot_start;
    add_increments(out);
    item = new();
    item.out = out;
    item.start = slot_start;
    track_queue.push_back(item);
    record_queue.push_back(item);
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
  endfunction

  // track stream and the drop rule

  function automatic void decide_pages();
    for (int index = 0; index < track_queue.size(); index++) begin
      tb_expect item;
      tb_expect owner;
      int unsigned page;
      item = track_queue[index];
      if (item.decided || now < item.start + WinFormat) continue;
      page = item.out.number % OutPages;
      owner = page_owner[page];
      item.decided = 1'b1;
      if (owner != null && !owner.done) begin
        item.dropped = 1'b1;
        add(CntPageDrop, 1);
        if (verbose) $display("%0d: event %0d dropped, page %0d busy", now, item.out.number, page);
        track_queue.delete(index);
        index--;
      end else begin
        page_owner[page] = item;
      end
    end
  endfunction

  function automatic void check_track_stream();
    tb_expect head;
    logic expect_valid;
    logic [TrackW-1:0] word;
    logic last;

    head = track_queue.size() > 0 ? track_queue[0] : null;
    expect_valid = 1'b0;
    if (head != null && head.decided) begin
      if (head.next_word == 0) begin
        head.due = head.start + LatencyCycles;
        if (any_accept && last_accept + 1 > head.due) head.due = last_accept + 1;
      end
      expect_valid = now >= head.due;
    end

    if (trk_tvalid_i !== expect_valid) begin
      if (expect_valid)
        fail($sformatf(
             "track word %0d of event %0d due at cycle %0d is not presented",
             head.next_word,
             head.out.number,
             head.due
             ));
      fail($sformatf("track word %032h at cycle %0d when none is due", trk_tdata_i, now));
    end
    if (!expect_valid) return;

    word = head.out.words[head.next_word];
    last = head.next_word == head.out.words.size() - 1;
    if (head.next_word > 0) word &= track_mask;
    if ((trk_tdata_i & (head.next_word > 0 ? track_mask : '1)) !== word || trk_tlast_i !== last)
      fail($sformatf(
           "event %0d word %0d: expected %032h last %0d, seen %032h last %0d",
           head.out.number,
           head.next_word,
           word,
           last,
           trk_tdata_i,
           trk_tlast_i
           ));
    if (on_time_check && head.next_word == 0 && now != head.start + LatencyCycles)
      fail($sformatf(
           "event %0d header at cycle %0d, expected %0d",
           head.out.number,
           now,
           head.start + LatencyCycles
           ));
    if (!trk_tready_i) return;

    head.next_word++;
    head.due = now + 1;
    if (head.next_word == head.out.words.size()) begin
      head.done = 1'b1;
      head.last_accept = now;
      last_accept = now;
      any_accept = 1'b1;
      void'(track_queue.pop_front());
    end
  endfunction

  // readout stream

  function automatic int occupancy(longint unsigned at_cycle);
    int accepted;
    accepted = 0;
    foreach (readout_accepts[index]) if (readout_accepts[index] <= at_cycle) accepted++;
    if (accepted > int'(ReadoutRecordWords * records_written))
      accepted = ReadoutRecordWords * records_written;
    return int'(ReadoutRecordWords * records_written) - accepted;
  endfunction

  function automatic void expected_record(tb_expect item,
                                          output logic [ReadoutW-1:0] words[ReadoutRecordWords]);
    readout_head_t   head;
    readout_counts_t tail;
    foreach (words[index]) words[index] = item.out.record[index];
    if (!item.dropped) return;
    head = words[0];
    head.count = '0;
    words[0] = head;
    words[3][0] = 1'b1;
  endfunction

  function automatic void drop_record(tb_expect item);
    if (occupancy(
            item.start + WinFormat + SlotCycles
        ) <= int'(ReadoutFifoWords - ReadoutRecordWords))
      fail($sformatf(
           "readout record of event %0d missing although the fifo had room", item.out.number));
    add(CntReadoutDrop, 1);
    irq_status[IrqReadoutDrop] = 1'b1;
    if (verbose) $display("%0d: readout record of event %0d dropped", now, item.out.number);
  endfunction

  function automatic void match_record();
    readout_head_t head;
    tb_expect item;
    logic [ReadoutW-1:0] words[ReadoutRecordWords];
    head = record_words[0];
    while (record_queue.size() > 0 && record_queue[0].out.number != head.number) begin
      drop_record(record_queue.pop_front());
    end
    if (record_queue.size() == 0)
      fail($sformatf("readout record of event %0d not expected: %016h", head.number, record_words[0]
           ));
    item = record_queue.pop_front();
    if (!item.decided)
      fail($sformatf("readout record of event %0d before its page decision", head.number));
    if (occupancy(item.start + LatencyCycles) > int'(ReadoutFifoWords - ReadoutRecordWords))
      fail($sformatf("readout record of event %0d written into a full fifo", head.number));
    expected_record(item, words);
    foreach (words[index]) begin
      if (record_words[index] !== words[index])
        fail($sformatf(
             "readout record of event %0d word %0d: expected %016h, seen %016h",
             head.number,
             index,
             words[index],
             record_words[index]
             ));
    end
    records_written++;
    add(CntReadoutWritten, 1);
  endfunction

  function automatic void check_readout_stream();
    if (!ro_tvalid_i || !ro_tready_i) return;
    last_readout = now;
    readout_accepts.push_back(now);
    if (ro_tlast_i !== (record_words.size() == ReadoutRecordWords - 1))
      fail($sformatf("readout tlast %0d on word %0d", ro_tlast_i, record_words.size()));
    record_words.push_back(ro_tdata_i);
    if (record_words.size() == ReadoutRecordWords) begin
      match_record();
      record_words.delete();
    end
  endfunction

  function automatic void check_reset_outputs();
    if (pready_i && psel_i && penable_i)
      fail($sformatf("apb access completes in reset at cycle %0d", now));
    if (trk_tvalid_i || ro_tvalid_i || irq_i)
      fail($sformatf(
           "output active in reset at cycle %0d: trk_tvalid %0d ro_tvalid %0d irq %0d",
           now,
           trk_tvalid_i,
           ro_tvalid_i,
           irq_i
           ));
  endfunction

  // records never seen by the end of a test were dropped
  function automatic void close_records();
    if (record_words.size() != 0) fail("readout stream stopped inside a record");
    while (record_queue.size() > 0) drop_record(record_queue.pop_front());
  endfunction

  function automatic bit outputs_pending();
    return capturing || track_queue.size() > 0;
  endfunction

  // one cycle

  always @(posedge clk_i) count <= count + 1;

  always @(posedge clk_i) begin
    link_cycle_t line[NumLinks];
    now = count;

    if (!rst_ni) begin
      reset_all();
      reset_left = ResetCycles;
      live = 1'b0;
    end else if (reset_left > 0) begin
      reset_left--;
      live = 1'b0;
    end else begin
      live = 1'b1;
    end

    if (!live) begin
      // random initial state settles at the first clock edges in reset
      if (now >= PowerUpCycles) check_reset_outputs();
    end else begin
      for (int unsigned link = 0; link < NumLinks; link++) begin
        line[link].stub_valid = link_stub_valid_i[link];
        line[link].stub = link_stub_i[link];
        line[link].frame_valid = link_frame_valid_i[link];
        line[link].frame_kind = link_frame_kind_i[link];
        line[link].frame = link_frame_i[link];
      end

      while (flights.size() > 0 && now >= flights[0].start + WinRelease) void'(flights.pop_front());
      if (pending && !aligned && now >= swap_cycle + SwapDelay) take_swap();

      if (aligned) begin
        slot_pos = (slot_pos + 1) % SlotCycles;
        if (slot_pos == 0) begin
          if (run) start_slot(line);
          else aligned = 1'b0;
        end
      end else if (run && flights.size() == 0) begin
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
      if (capturing) begin
        capture_cycle(line);
        if (slot_pos == LastCycle) finish_slot();
      end

      decide_pages();
      check_track_stream();
      check_readout_stream();

      if (psel_i && penable_i && pready_i && pwrite_i && !pslverr_i) apply_write(paddr_i, pwdata_i);
    end
  end

  `GCT_ASSERT(ApbResponseKnown, psel_i && penable_i && pready_i |-> !$isunknown(pslverr_i))
  `GCT_ASSERT(ReadDataKnown,
              psel_i && penable_i && pready_i && !pwrite_i && !pslverr_i |-> !$isunknown(prdata_i))
  `GCT_ASSERT(IrqKnown, !$isunknown(irq_i))

endmodule
