`include "gct_assert.svh"

module tb_scoreboard
  import gct_pkg::*;
  import gct_const_pkg::*;
  import gct_model_pkg::*;
  import gct_spy_model_pkg::*;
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
  // track word bits that do not depend on the fit, the hit mask, canonical id, d0 and spare
  localparam logic [TrackW-1:0] FitFreeMask = {
    {(TrackW - 40) {1'b0}}, {NumLayers{1'b1}}, {QualW{1'b0}}, {31{1'b1}}
  };

  tb_block_state state;
  longint unsigned count;
  longint unsigned now;
  int unsigned reset_left;
  bit live;

  // streams
  tb_expect track_queue[$];
  longint unsigned last_accept;
  bit any_accept;
  bit on_time_check;
  tb_expect record_queue[$];
  logic [ReadoutW-1:0] record_words[$];
  longint unsigned readout_accepts[$];
  int unsigned records_written;
  longint unsigned last_readout;
  logic [TrackW-1:0] track_mask;

  // spy capture
  localparam int unsigned SpyIdleLimit = 16;
  gct_spy_model spy;
  spy_event spy_waiting[$];
  slot_in spy_inputs[$];
  spy_enables_t spy_enables[$];
  tb_expect spy_items[$];
  bit spy_packet;
  longint unsigned spy_starts[$];
  int unsigned spy_idle;
  int unsigned spy_segment_cycles;
  bit spy_segment_stalled;
  logic spy_irq;
  logic spy_irq_enable;
  bit spy_drop_now;

  initial begin
    state = new();
    spy = new();
    state.verbose = $test$plusargs("VERBOSE");
    track_mask = '1;
    if ($test$plusargs("NO_FIT_CHECK")) track_mask = FitFreeMask;
    reset_all();
  end

  function automatic void reset_all();
    state.reset();
    track_queue.delete();
    any_accept = 1'b0;
    record_queue.delete();
    record_words.delete();
    readout_accepts.delete();
    records_written = 0;
    spy.reset();
    spy_waiting.delete();
    spy_inputs.delete();
    spy_enables.delete();
    spy_items.delete();
    spy_packet = 1'b0;
    spy_starts.delete();
    spy_idle = 0;
    spy_segment_cycles = 0;
    spy_segment_stalled = 1'b0;
    spy_irq = 1'b0;
    spy_irq_enable = 1'b0;
  endfunction

  function automatic int unsigned expected_counter(int unsigned address);
    return state.counter(address);
  endfunction

  function automatic bit bank_in_use(logic bank);
    return state.bank_in_use(bank);
  endfunction

  function automatic logic [31:0] expected_status();
    return state.status();
  endfunction

  function automatic logic [31:0] expected_irq_status();
    return 32'(state.irq_status) | (32'(spy_irq) << IrqSpyDrop);
  endfunction

  function automatic logic expected_irq();
    return |(state.irq_status & state.irq_enable) || (spy_irq && spy_irq_enable);
  endfunction

  // track stream and the drop rule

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

  // the formatter can finish early in its window, so room is judged at the window start,
  // where the fifo holds at least as many words as at the write
  function automatic void drop_record(tb_expect item);
    if (occupancy(item.start + WinFormat) <= int'(ReadoutFifoWords - ReadoutRecordWords))
      fail($sformatf(
           "readout record of event %0d missing although the fifo had room", item.out.number));
    state.add(CntReadoutDrop, 1);
    state.irq_status[IrqReadoutDrop] = 1'b1;
    if (state.verbose) $display("%0d: readout record of event %0d dropped", now, item.out.number);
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
    spy_order(item);
    if (!item.decided)
      fail($sformatf("readout record of event %0d before its page decision", head.number));
    if (occupancy(item.start + LatencyCycles) > int'(ReadoutFifoWords - ReadoutRecordWords))
      fail($sformatf("readout record of event %0d written into a full fifo", head.number));
    expected_record(item, words);

    // the whole record goes to the log before the first differing word fails the test
    foreach (words[index]) begin
      if (record_words[index] !== words[index]) begin
        foreach (words[shown]) begin
          $display("record of event %0d word %0d: expected %016h, seen %016h", head.number, shown,
                   words[shown], record_words[shown]);
        end
        break;
      end
    end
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
    state.add(CntReadoutWritten, 1);
  endfunction

  function automatic void check_readout_stream();
    if (spy_stream()) return;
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

  // spy capture

  // registers at cycle 0, decisions at cycles 88 and 720, drops counted in their cycle
  function automatic void spy_decide(tb_expect item);
    int unsigned busy;
    int unsigned size;
    if (state.capturing && state.slot_start == now && state.slot_valid) begin
      spy_waiting.push_back(spy.start(state.model.next_number, state.slot_tag, now));
      spy_inputs.push_back(null);
      spy_enables.push_back(state.line_enable);
      spy_items.push_back(null);
    end
    if (item != null) begin
      spy_inputs[spy_inputs.size()-1] = state.capture;
      spy_enables[spy_enables.size()-1] = state.line_enable;
      spy_items[spy_items.size()-1] = item;
    end

    busy = spy.busy_drops;
    size = spy.size_drops;
    foreach (spy_waiting[index]) begin
      spy_event event_item;
      event_item = spy_waiting[index];
      if (now == event_item.start + SpyEarlyCycle)
        spy.early(event_item, spy_inputs[index], spy_enables[index], spy_items[index].out, now);
      if (now == event_item.start + SpyLateCycle) begin
        if (!spy_items[index].decided)
          fail($sformatf("event %0d has no page decision at its spy decision", event_item.number));
        spy.late(event_item, spy_items[index].dropped, now);
      end
    end
    while (spy_waiting.size() > 0 && spy_waiting[0].late_done) begin
      void'(spy_waiting.pop_front());
      void'(spy_inputs.pop_front());
      void'(spy_enables.pop_front());
      void'(spy_items.pop_front());
    end
    state.add(CntSpyBusy, spy.busy_drops - busy);
    state.add(CntSpySize, spy.size_drops - size);
    spy_drop_now = spy.busy_drops != busy || spy.size_drops != size;
    if (spy_drop_now && state.verbose)
      $display("%0d: spy selection dropped, %0d busy and %0d size drops", now, spy.busy_drops,
               spy.size_drops);
  endfunction

  // A held record is ready once the formatter window of its event has ended, and the stream may
  // then idle for SpyIdleLimit cycles. A segment that holds track-section words may wait longer,
  // until the formatter has written the whole section. The only bound the interface gives for
  // that is the header of the event on the track stream in its cycle 1024.
  function automatic longint unsigned spy_idle_from();
    if (spy.waits_for_tracks()) return spy.held.start + LatencyCycles;
    return spy.held.start + WinFormat + SlotCycles;
  endfunction

  // record words of the held record accepted so far, segment words left out
  function automatic int unsigned spy_words_sent();
    int unsigned offset;
    offset = spy.position % SpyPacketWords;
    return spy.position / SpyPacketWords * SpySegmentWords + (offset > 0 ? offset - 1 : 0);
  endfunction

  function automatic bit spy_stream();
    logic [ReadoutW-1:0] word;
    bit last;
    if (record_words.size() != 0) return 1'b0;
    if (spy_packet) begin
      spy_segment_cycles++;
      if (!ro_tready_i) spy_segment_stalled = 1'b1;
    end
    if (!ro_tvalid_i) begin
      if (spy.ready() && now > spy_idle_from()) begin
        spy_idle++;
        if (spy_idle > SpyIdleLimit)
          fail($sformatf(
               "%s %0d cycles at cycle %0d (cycle %0d of event %0d), %0d of its %0d words sent",
               "readout stream idle while a spy record waits for",
               spy_idle,
               now,
               now - spy.held.start,
               spy.held.number,
               spy_words_sent(),
               spy.held.words.size()
               ));
      end else begin
        spy_idle = 0;
      end
      return 1'b0;
    end
    spy_idle = 0;
    if (!spy_packet && ro_tdata_i[ReadoutW-1-:4] != ReadoutKindSpy) return 1'b0;

    if (!spy.next_word(word, last))
      fail($sformatf("spy segment word %016h at cycle %0d with no spy record ready", ro_tdata_i, now
           ));
    if (!spy_packet) begin
      spy_starts.push_back(now);
      spy_segment_cycles = 1;
      spy_segment_stalled = !ro_tready_i;
    end
    spy_packet = 1'b1;
    if (ro_tdata_i !== word || ro_tlast_i !== last)
      fail($sformatf(
           "spy record of event %0d word %0d: expected %016h last %0d, seen %016h last %0d",
           spy.held.number,
           spy.position,
           word,
           last,
           ro_tdata_i,
           ro_tlast_i
           ));
    if (!ro_tready_i) return 1'b1;

    last_readout = now;
    if (last) begin
      spy_packet = 1'b0;
      if (!spy_segment_stalled && spy_segment_cycles > SpyPacketWords)
        fail($sformatf(
             "spy segment %0d of event %0d took %0d cycles to cycle %0d with ro_tready_i high",
             spy.position / SpyPacketWords,
             spy.held.number,
             spy_segment_cycles,
             now
             ));
    end
    if (spy.accept(now)) begin
      state.add(CntSpySent, 1);
      if (state.verbose) $display("%0d: spy record sent", now);
    end
    return 1'b1;
  endfunction

  // The readout record is written before the early decision that follows cycle 720 of its
  // event, and from then on it goes ahead of every segment that starts. Two cycles are allowed
  // for the fifo write and the choice of the next packet.
  function automatic void spy_order(tb_expect item);
    foreach (spy_starts[index]) begin
      if (spy_starts[index] > item.start + WinFormat + SpyEarlySlotCycle + 2)
        fail($sformatf(
             "spy segment started at cycle %0d ahead of the readout record of event %0d",
             spy_starts[index],
             item.out.number
             ));
    end
    spy_starts.delete();
  endfunction

  function automatic void spy_write(logic [ApbAddrW-1:0] address, logic [ApbDataW-1:0] wdata);
    case (address)
      RegSpyCtrl: spy.set_ctrl(wdata);
      RegSpyTag: spy.set_tag(wdata);
      RegSpyEvery: spy.set_every(wdata);
      RegIrqStatus: if (wdata[IrqSpyDrop]) spy_irq = 1'b0;
      RegIrqEnable: spy_irq_enable = wdata[IrqSpyDrop];
      default: ;
    endcase
  endfunction

  // records never seen by the end of a test were dropped
  function automatic void close_records();
    if (record_words.size() != 0) fail("readout stream stopped inside a record");
    if (spy_packet) fail("readout stream stopped inside a spy segment");
    if (spy.held != null) fail($sformatf("spy record of event %0d never sent", spy.held.number));
    while (record_queue.size() > 0) drop_record(record_queue.pop_front());
  endfunction

  function automatic bit outputs_pending();
    return state.capturing || track_queue.size() > 0 || spy.held != null;
  endfunction

  // one cycle

  always @(posedge clk_i) count <= count + 1;

  always @(posedge clk_i) begin
    link_cycle_t line[NumLinks];
    tb_expect item;
    now = count;
    state.now = now;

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
      sample_links(link_stub_i, link_stub_valid_i, link_frame_i, link_frame_valid_i,
                   link_frame_kind_i, line);
      item = state.step(line);
      if (item != null) begin
        track_queue.push_back(item);
        record_queue.push_back(item);
      end
      state.decide_pages(track_queue);
      check_track_stream();
      check_readout_stream();
      spy_decide(item);

      if (psel_i && penable_i && pready_i && pwrite_i && !pslverr_i) begin
        state.write(paddr_i, pwdata_i);
        spy_write(paddr_i, pwdata_i);
      end

      // a drop in the cycle of an IRQ_STATUS write keeps its bit set
      if (spy_drop_now) spy_irq = 1'b1;
    end
  end

  `GCT_ASSERT(ApbResponseKnown, psel_i && penable_i && pready_i |-> !$isunknown(pslverr_i))
  `GCT_ASSERT(ReadDataKnown,
              psel_i && penable_i && pready_i && !pwrite_i && !pslverr_i |-> !$isunknown(prdata_i))
  `GCT_ASSERT(IrqKnown, !$isunknown(irq_i))

endmodule
