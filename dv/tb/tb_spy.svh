  // spy capture

  // A small record kept early leaves the buffer by about cycle 1,150 of its event even when the
  // readout record is written as late as cycle 1024, so selections this many slots apart find it free.
  localparam int unsigned SpyGapSlots = 17;
  localparam int unsigned SpyEvents = 64;
  localparam int unsigned SpyWholeEvents = 30;
  localparam int unsigned SpyFullEvents = 12;
  // cycles of one segment and the readout record that may go ahead of it
  localparam int unsigned SpySegmentCycles = SpyPacketWords + ReadoutRecordWords + 2;
  localparam int unsigned SpyLeaveMargin = 40;

  class tb_spy_sent;
    tb_event item;
    tb_link_frame frames[NumLinks];
  endclass

  class tb_spy_packet;
    logic [TrackW-1:0] words[$];
  endclass

  tb_spy_sent spy_sent[$];
  logic [NumLinks-1:0] spy_link_enable;
  longint unsigned spy_enable_from[$];
  logic [NumLinks-1:0] spy_enable_value[$];
  int unsigned spy_low_run;
  int unsigned spy_low_longest;
  bit spy_capture_on;
  tb_spy_packet ro_packets[$];
  tb_spy_packet trk_packets[$];
  tb_spy_packet ro_open;
  tb_spy_packet trk_open;
  int unsigned spy_records_seen;
  int unsigned spy_seen_base;
  bit spy_leave_check;

  // both sinks, packet by packet, apart from the scoreboard
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ro_open  = null;
      trk_open = null;
    end else if (spy_capture_on) begin
      spy_low_run = ro_tready ? 0 : spy_low_run + 1;
      if (spy_low_run > spy_low_longest) spy_low_longest = spy_low_run;
      if (ro_tvalid && ro_tready) begin
        if (ro_open == null) ro_open = new();
        ro_open.words.push_back(TrackW'(ro_tdata));
        if (ro_tlast) begin
          ro_packets.push_back(ro_open);
          ro_open = null;
        end
      end
      if (trk_tvalid && trk_tready) begin
        if (trk_open == null) trk_open = new();
        trk_open.words.push_back(trk_tdata);
        if (trk_tlast) begin
          trk_packets.push_back(trk_open);
          trk_open = null;
        end
      end
    end
  end

  // With the readout stream always ready, a kept record leaves whole once its track section is
  // written, which is at the latest when the event's header is presented in cycle 1024.
  always @(posedge clk_i) begin
    if (rst_ni && spy_leave_check && sb.spy.held != null && sb.spy.held.late_done) begin
      spy_event item;
      longint unsigned limit;
      item  = sb.spy.held;
      limit = item.start + LatencyCycles + item.segments() * SpySegmentCycles + SpyLeaveMargin;
      if (sb.now > limit)
        fail($sformatf(
             "spy record of event %0d kept in its cycle %0d, %0d of its %0d words sent by its cycle %0d",
             item.number,
             item.kept_at - item.start,
             sb.spy_words_sent(),
             item.words.size(),
             sb.now - item.start
             ));
    end
  end

  // registers

  task automatic spy_access(input logic write, input logic [ApbAddrW-1:0] address,
                            input logic [ApbDataW-1:0] wdata, output logic [ApbDataW-1:0] rdata,
                            input logic expect_error);
    tb_apb_request item;
    int unsigned waits;
    item = new();
    item.write = write;
    item.address = address;
    item.wdata = wdata;
    apb.transfer(item);
    rdata = item.rdata;
    waits = address >= CntSpySent ? 2 : 0;
    if (item.error !== expect_error)
      fail($sformatf(
           "apb %s %04h: pslverr %0d, expected %0d",
           write ? "write" : "read",
           address,
           item.error,
           expect_error
           ));
    if (!expect_error && item.waits != waits)
      fail($sformatf(
           "apb access to %04h took %0d wait states, expected %0d", address, item.waits, waits));
  endtask

  task automatic spy_write(logic [ApbAddrW-1:0] address, logic [ApbDataW-1:0] value);
    logic [ApbDataW-1:0] unused;
    spy_access(1'b1, address, value, unused, 1'b0);
  endtask

  task automatic spy_read(input logic [ApbAddrW-1:0] address, output logic [ApbDataW-1:0] value);
    spy_access(1'b0, address, '0, value, 1'b0);
  endtask

  task automatic spy_configure(logic [3:0] ctrl, logic [TagW-1:0] tag, int unsigned every);
    spy_write(RegSpyTag, 32'(tag));
    spy_write(RegSpyEvery, every);
    spy_write(RegSpyCtrl, 32'(ctrl));
  endtask

  // The read may return the state of its own cycle or of the cycle before, so a read at a
  // change of state is not judged.
  task automatic spy_check_status(string what, bit must_judge = 1'b0);
    logic [ApbDataW-1:0] value;
    logic [ApbDataW-1:0] expected;
    longint unsigned done;
    spy_read(RegSpyStatus, value);
    done = apb.last_done;
    expected = sb.spy.status(done);
    if (expected != sb.spy.status(done - 1) || !sb.spy.status_settled(done)
        || !sb.spy.status_settled(done - 1)) begin
      if (must_judge) fail($sformatf("SPY_STATUS %s read at a change of state", what));
      return;
    end
    if (value !== expected)
      fail($sformatf("SPY_STATUS %s reads %08h at cycle %0d, expected %08h", what, value, done,
                     expected));
  endtask

  // LINK_EN from the cycle after the write, as the raw section takes it
  task automatic spy_set_link_enable(logic [NumLinks-1:0] value);
    reg_write(RegLinkEn, 32'(value));
    spy_link_enable = value;
    spy_enable_from.push_back(apb.last_done + 1);
    spy_enable_value.push_back(value);
  endtask

  function automatic logic [NumLinks-1:0] spy_enable_at(longint unsigned at_cycle);
    logic [NumLinks-1:0] value;
    value = LinkEnReset[NumLinks-1:0];
    foreach (spy_enable_from[index]) if (spy_enable_from[index] <= at_cycle) value = spy_enable_value[index];
    return value;
  endfunction

  // reset values, read-back and the read-only status
  task automatic spy_register_checks();
    logic [ApbDataW-1:0] value;
    logic [ApbAddrW-1:0] registers[4] = '{RegSpyCtrl, RegSpyTag, RegSpyEvery, RegSpyStatus};
    logic [ApbDataW-1:0] patterns[3] = '{32'h0000_000A, 32'h0000_0A5C, 32'h0000_C35A};
    foreach (registers[index]) begin
      spy_read(registers[index], value);
      if (value !== '0) fail($sformatf("spy register %04h resets to %08h", registers[index], value));
    end
    foreach (patterns[index]) begin
      spy_write(registers[index], patterns[index]);
      spy_read(registers[index], value);
      if (value !== patterns[index])
        fail($sformatf(
             "spy register %04h reads %08h after writing %08h",
             registers[index],
             value,
             patterns[index]
             ));
    end
    spy_access(1'b1, RegSpyStatus, 32'h1, value, 1'b1);
    spy_configure(4'h0, '0, 0);
  endtask

  // stimulus

  task automatic spy_begin();
    apply_reset();
    spy_sent.delete();
    ro_packets.delete();
    trk_packets.delete();
    spy_link_enable = LinkEnReset[NumLinks-1:0];
    spy_enable_from.delete();
    spy_enable_value.delete();
    spy_low_run = 0;
    spy_low_longest = 0;
    spy_seen_base = sb.state.events_seen;
    spy_capture_on = 1'b1;
    spy_leave_check = 1'b0;
  endtask

  // frames are built once, so the words compared later are those the drivers sent
  task automatic spy_send(tb_event events[$]);
    if (links_idle() && driver_busy == '0 && sb.state.aligned) wait_slot_cycle(LastCycle);
    @(negedge clk_i);
    foreach (events[index]) begin
      tb_spy_sent sent;
      sent = new();
      sent.item = events[index];
      for (int unsigned link = 0; link < NumLinks; link++) begin
        sent.frames[link] = events[index].frame_of(link);
        link_queue[link].push_back(sent.frames[link]);
      end
      if (!events[index].empty) spy_sent.push_back(sent);
    end
    if (dump_path != "") write_cases(dump_path, events);
  endtask

  function automatic void spy_gap(ref tb_event events[$], input int unsigned slots);
    repeat (slots) begin
      tb_event empty_slot;
      empty_slot = new('0, 1'b1);
      events.push_back(empty_slot);
    end
  endfunction

  function automatic logic [TagW-1:0] spy_other_tag(logic [TagW-1:0] first,
                                                     logic [TagW-1:0] second = '0);
    logic [TagW-1:0] tag;
    do tag = random_tag(); while (tag == first || tag == second);
    return tag;
  endfunction

  function automatic tb_event spy_small_event(logic [TagW-1:0] tag);
    tb_event event_item;
    event_item = track_event(urange(1, 2), urange(5, 15));
    event_item.tag = tag;
    return event_item;
  endfunction

  // Stubs of layers 6 and 7 select no memory, so the event has no truncation. A track would, because
  // it also seeds the types that the default constants give no match quota.
  function automatic tb_event spy_clean_event(logic [TagW-1:0] tag);
    tb_event event_item;
    event_item = new(tag);
    for (int unsigned index = 0; index < 10; index++) begin
      void'(event_item.place(gen.stub_word(
          NumLayers + index % 2, int'(urange(0, 4095)), longint'(urange(0, 8 * RegionSpan - 1)), 0
      )));
    end
    return event_item;
  endfunction

  // one memory takes 40 copies in one event, so its budget truncates
  function automatic tb_event spy_flood_event(logic [TagW-1:0] tag);
    tb_event event_item;
    event_item = spy_clean_event(tag);
    for (int unsigned index = 0; index < 40; index++) begin
      void'(event_item.place(gen.stub_word(
          2, DefaultConsts.radius[2], 2 * RegionSpan + RegionSpan / 2 + 5 * index, 40 * index
      )));
    end
    return event_item;
  endfunction

  // six copies for one memory in one cycle, two of them refused
  function automatic tb_event spy_port_event(logic [TagW-1:0] tag);
    tb_event event_item;
    int unsigned at_cycle;
    event_item = spy_clean_event(tag);
    for (at_cycle = 40; at_cycle < LastCycle; at_cycle++) begin
      bit free;
      free = 1'b1;
      for (int unsigned link = 0; link < PortLimit + 2; link++) free &= !event_item.used[link][at_cycle];
      if (free) break;
    end
    for (int unsigned link = 0; link < PortLimit + 2; link++) begin
      if (!event_item.add_stub(link, at_cycle, gen.stub_word(
              2, DefaultConsts.radius[2], 5 * RegionSpan + RegionSpan / 2 + 7 * link, 100 * link
          )))
        fail("port truncation stubs could not be placed");
    end
    return event_item;
  endfunction

  // a full event with extra headers on link 5 from cycle 1 on, so its raw section grows by one word each
  function automatic tb_event spy_full_event(logic [TagW-1:0] tag, int unsigned extra);
    tb_event event_item;
    event_item = full_event(16);
    event_item.tag = tag;
    for (int unsigned cycle = 1; cycle <= extra; cycle++) begin
      timed_frame_t frame;
      frame.cycle = cycle;
      frame.kind  = FRAME_HEADER;
      frame.word  = {20'(cycle), tag};
      event_item.extra_frames[5].push_back(frame);
    end
    return event_item;
  endfunction

  // valid events whose slot has ended since spy_begin
  task automatic spy_wait_events(int unsigned count);
    while (sb.state.events_seen < spy_seen_base + count) @(posedge clk_i);
  endtask

  task automatic spy_wait_started(int unsigned count);
    do @(posedge clk_i); while (sb.spy.log.size() < count);
  endtask

  // the edge after which the next cycle is the given cycle
  task automatic spy_wait_cycle(longint unsigned target);
    while (cycle + 1 < target) @(posedge clk_i);
  endtask

  function automatic longint unsigned spy_slot_start(int unsigned slot);
    return sb.state.align_cycle + longint'(slot) * SlotCycles;
  endfunction

  // expected raw section from the frames the drivers were given, with the link enables of an
  // event that started at the given cycle, or those of now before it is sent
  function automatic void spy_stimulus_raw(tb_spy_sent sent, output logic [ReadoutW-1:0] words[$],
                                           input longint start = -1);
    link_cycle_t grid[NumLinks][SlotCycles];
    for (int unsigned link = 0; link < NumLinks; link++) begin
      link_cycle_t line[$];
      sent.frames[link].expand(line);
      for (int unsigned cycle = 0; cycle < SlotCycles; cycle++) grid[link][cycle] = line[cycle];
    end
    words = {};
    for (int unsigned cycle = 0; cycle < SlotCycles; cycle++) begin
      logic [NumLinks-1:0] stubs;
      logic [NumLinks-1:0] frames;
      logic [NumLinks-1:0] enable;
      enable = start < 0 ? spy_link_enable : spy_enable_at(longint'(start) + cycle);
      for (int unsigned link = 0; link < NumLinks; link++) begin
        stubs[link]  = enable[link] && grid[link][cycle].stub_valid;
        frames[link] = enable[link] && grid[link][cycle].frame_valid;
      end
      if (stubs == '0 && frames == '0) continue;
      words.push_back({7'(cycle), 9'b0, frames, stubs});
      for (int unsigned link = 0; link < NumLinks; link++) begin
        if (stubs[link]) words.push_back(grid[link][cycle].stub);
      end
      for (int unsigned link = 0; link < NumLinks; link++) begin
        if (frames[link]) words.push_back({31'b0, grid[link][cycle].frame_kind, grid[link][cycle].frame});
      end
    end
  endfunction

  function automatic int unsigned spy_raw_size(tb_event event_item);
    tb_spy_sent sent;
    logic [ReadoutW-1:0] words[$];
    sent = new();
    for (int unsigned link = 0; link < NumLinks; link++) sent.frames[link] = event_item.frame_of(link);
    spy_stimulus_raw(sent, words);
    return words.size();
  endfunction

  // outcomes in the model's log

  function automatic int unsigned spy_kept(bit raw);
    int unsigned count;
    count = 0;
    foreach (sb.spy.log[index]) count += sb.spy.log[index].kept && sb.spy.log[index].raw == raw;
    return count;
  endfunction

  function automatic void spy_history(int unsigned count, output spy_event log[$]);
    if (sb.spy.log.size() < count)
      fail($sformatf("%0d valid events started, expected %0d", sb.spy.log.size(), count));
    log = sb.spy.log;
  endfunction

  function automatic void spy_expect(bit condition, string what);
    if (!condition) fail($sformatf("spy stimulus missed its case: %s", what));
  endfunction

  // a received record against the frames sent, the track sink and the readout record on the stream
  function automatic void spy_check_record(spy_segment_head_t head, logic [ReadoutW-1:0] body[$],
                                           ref tb_spy_packet by_record[int unsigned],
                                           ref tb_spy_packet by_tracks[int unsigned],
                                           ref int unsigned counts[3]);
    int found;
    int unsigned position;
    logic [ReadoutW-1:0] raw[$];
    tb_spy_packet tracks;

    found = -1;
    foreach (sb.spy.log[index]) begin
      if (sb.spy.log[index].number == head.number && sb.spy.log[index].tag == head.tag) found = index;
    end
    if (found < 0 || found >= spy_sent.size())
      fail($sformatf("spy record of event %0d tag %03h matches no event sent", head.number, head.tag));
    if (spy_sent[found].item.tag != head.tag)
      fail($sformatf("spy record of event %0d carries tag %03h", head.number, head.tag));

    position = 0;
    if (head.raw) begin
      spy_stimulus_raw(spy_sent[found], raw, longint'(sb.spy.log[found].start));
      if (head.raw_words != raw.size())
        fail($sformatf(
             "spy record of event %0d counts %0d raw words, the links carried %0d",
             head.number,
             head.raw_words,
             raw.size()
             ));
      foreach (raw[index]) begin
        if (index >= body.size() || body[index] !== raw[index])
          fail($sformatf(
               "spy record of event %0d raw word %0d: links carried %016h, record holds %016h",
               head.number,
               index,
               raw[index],
               index < body.size() ? body[index] : 'x
               ));
      end
      position = raw.size();
      counts[0]++;
    end else if (head.raw_words != 0) begin
      fail($sformatf("spy record of event %0d without raw section counts raw words", head.number));
    end

    tracks = by_tracks.exists(head.number) ? by_tracks[head.number] : null;
    if (head.track_section != (tracks != null))
      fail($sformatf(
           "spy record of event %0d: track section %0d, track sink saw %0d words",
           head.number,
           head.track_section,
           tracks == null ? 0 : tracks.words.size()
           ));
    if (tracks != null) begin
      if (head.tracks != tracks.words.size() - 1)
        fail($sformatf(
             "spy record of event %0d counts %0d tracks, the track sink saw %0d",
             head.number,
             head.tracks,
             tracks.words.size() - 1
             ));
      foreach (tracks.words[index]) begin
        logic [TrackW-1:0] word;
        if (position + 1 >= body.size()) fail($sformatf("spy record of event %0d ends early", head.number));
        word = {body[position], body[position+1]};
        if (word !== tracks.words[index])
          fail($sformatf(
               "spy record of event %0d track word %0d: track sink saw %032h, record holds %032h",
               head.number,
               index,
               tracks.words[index],
               word
               ));
        position += 2;
      end
      counts[1]++;
    end else if (head.tracks != 0) begin
      fail($sformatf("spy record of event %0d without track section counts tracks", head.number));
    end

    if (body.size() != position + ReadoutRecordWords)
      fail($sformatf(
           "spy record of event %0d holds %0d words, expected %0d",
           head.number,
           body.size(),
           position + ReadoutRecordWords
           ));
    if (by_record.exists(head.number)) begin
      for (int unsigned index = 0; index < ReadoutRecordWords; index++) begin
        if (body[position+index] !== by_record[head.number].words[index][ReadoutW-1:0])
          fail($sformatf(
               "spy record of event %0d readout word %0d: stream record %016h, spy record %016h",
               head.number,
               index,
               by_record[head.number].words[index][ReadoutW-1:0],
               body[position+index]
               ));
      end
      counts[2]++;
    end
  endfunction

  // counts of records compared with the stimulus, the track sink and the readout records
  function automatic void spy_compare_records(output int unsigned counts[3]);
    tb_spy_packet by_record[int unsigned];
    tb_spy_packet by_tracks[int unsigned];
    spy_segment_head_t first;
    logic [ReadoutW-1:0] body[$];
    int next_segment;

    counts = '{0, 0, 0};
    spy_records_seen = 0;
    foreach (trk_packets[index]) begin
      header_word_t header;
      header = trk_packets[index].words[0];
      by_tracks[header.number] = trk_packets[index];
    end
    foreach (ro_packets[index]) begin
      readout_head_t head;
      head = ro_packets[index].words[0][ReadoutW-1:0];
      if (head.kind == ReadoutKindEvent && ro_packets[index].words.size() == ReadoutRecordWords)
        by_record[head.number] = ro_packets[index];
    end

    next_segment = 0;
    foreach (ro_packets[index]) begin
      spy_segment_head_t head;
      head = ro_packets[index].words[0][ReadoutW-1:0];
      if (head.kind != ReadoutKindSpy) continue;
      if (head.segment != next_segment)
        fail($sformatf("spy segment %0d of event %0d after segment %0d", head.segment, head.number,
                       next_segment - 1));
      if (head.segment == 0) begin
        first = head;
        body  = {};
      end else if ({head.tag, head.number, head.raw, head.rules, head.tracks, head.raw_words,
                    head.track_section} != {first.tag, first.number, first.raw, first.rules,
                    first.tracks, first.raw_words, first.track_section}) begin
        fail($sformatf("spy segment %0d of event %0d differs from its first segment", head.segment,
                       head.number));
      end
      if (!head.last && ro_packets[index].words.size() != SpyPacketWords)
        fail($sformatf("spy segment %0d of event %0d holds %0d words", head.segment, head.number,
                       ro_packets[index].words.size()));
      for (int unsigned word = 1; word < ro_packets[index].words.size(); word++)
        body.push_back(ro_packets[index].words[word][ReadoutW-1:0]);
      next_segment = head.last ? 0 : next_segment + 1;
      if (head.last) begin
        spy_check_record(first, body, by_record, by_tracks, counts);
        spy_records_seen++;
      end
    end
    if (next_segment != 0) fail("readout stream ended inside a spy record");
  endfunction

  // drain, counters, status and the records against the stimulus
  task automatic spy_finish(output int unsigned counts[3]);
    logic [ApbDataW-1:0] value;
    logic [ApbAddrW-1:0] counters[3] = '{CntSpySent, CntSpyBusy, CntSpySize};
    drain();
    foreach (counters[index]) begin
      spy_read(counters[index], value);
      if (value !== 32'(sb.expected_counter(counters[index])))
        fail($sformatf(
             "spy counter %04h reads %0d, expected %0d",
             counters[index],
             value,
             sb.expected_counter(
                 counters[index]
             )
             ));
    end
    spy_check_status("after the drain", 1'b1);
    spy_compare_records(counts);
    if (spy_records_seen != sb.spy.sent || spy_records_seen != spy_kept(1'b1) + spy_kept(1'b0))
      fail($sformatf("%0d spy records received, the model sent %0d and kept %0d", spy_records_seen,
                     sb.spy.sent, spy_kept(1'b1) + spy_kept(1'b0)));
    $display("spy: %0d events, %0d kept with raw words, %0d without, %0d busy and %0d size drops",
             sb.spy.log.size(), spy_kept(1'b1), spy_kept(1'b0), sb.spy.busy_drops,
             sb.spy.size_drops);
    $display("spy: %0d records against the links, %0d against the track sink, %0d %s", counts[0],
             counts[1], counts[2], "against the readout records");
  endtask

  // tests

  // the tag of events 1, 3 and 5 until SPY_TAG changes in the gap after event 5
  task automatic test_spy_tag();
    tb_event events[$];
    logic [TagW-1:0] first_tag;
    logic [TagW-1:0] second_tag;
    int unsigned counts[3];
    spy_event log[$];
    spy_begin();
    spy_register_checks();
    first_tag  = 12'h3A5;
    second_tag = 12'h5C3;
    spy_configure(4'b0001, first_tag, 0);
    start_run();

    events.push_back(spy_small_event(spy_other_tag(first_tag, second_tag)));
    events.push_back(spy_small_event(first_tag));
    events.push_back(spy_small_event(spy_other_tag(first_tag, second_tag)));
    events.push_back(spy_small_event(first_tag));
    spy_gap(events, SpyGapSlots);
    events.push_back(spy_small_event(second_tag));
    events.push_back(spy_small_event(first_tag));
    spy_gap(events, SpyGapSlots);
    events.push_back(spy_small_event(first_tag));
    events.push_back(spy_small_event(second_tag));
    spy_send(events);

    spy_wait_started(6);
    wait_cycles(4 * SlotCycles + 30);
    spy_write(RegSpyTag, 32'(second_tag));
    wait_events(2);
    spy_finish(counts);
    spy_history(8, log);

    spy_expect(log[0].rules == 0 && log[2].rules == 0, "other tags selected");
    spy_expect(log[1].kept && log[1].raw, "first match kept with raw words");
    spy_expect(log[3].busy_drop, "second match dropped as busy");
    spy_expect(log[4].rules == 0, "second tag selected before the write");
    spy_expect(log[5].kept && log[6].rules == 0 && log[7].kept,
               "tag change between events 5 and 6");
    spy_expect(counts[0] == 3, "three records compared with the links");
  endtask

  // every third event, none with N = 0, and a restart written in cycle 0 of event 10
  task automatic test_spy_every();
    tb_event events[$];
    int unsigned counts[3];
    spy_event log[$];
    int unsigned restart_slot;
    longint unsigned restart_start;
    logic [ApbDataW-1:0] value;
    spy_begin();
    spy_configure(4'b0010, '0, 3);
    spy_read(RegSpyEvery, value);
    if (value !== 32'd3) fail($sformatf("SPY_EVERY reads %08h", value));
    start_run();

    repeat (6) events.push_back(spy_small_event(random_tag()));
    spy_gap(events, SpyGapSlots);
    repeat (4) events.push_back(spy_small_event(random_tag()));
    spy_gap(events, 3);
    restart_slot = events.size();
    repeat (6) events.push_back(spy_small_event(random_tag()));
    spy_gap(events, 2);
    spy_send(events);

    spy_wait_started(6);
    wait_cycles(2 * SlotCycles + 30);
    spy_write(RegSpyEvery, 0);

    // the write completes in cycle 0, so event 10 still counts under N = 0
    restart_start = spy_slot_start(restart_slot);
    do wait_slot_cycle(LastCycle); while (cycle + 2 < restart_start);
    spy_write(RegSpyEvery, 3);
    if (apb.last_done != restart_start)
      fail($sformatf("SPY_EVERY write at cycle %0d, event 10 starts at %0d", apb.last_done,
                     restart_start));
    spy_finish(counts);
    spy_history(14, log);

    spy_expect(log[2].kept && log[2].rules == 4'b0010, "third event kept");
    spy_expect(log[5].busy_drop, "sixth event dropped as busy");
    for (int unsigned index = 6; index <= 10; index++)
      spy_expect(log[index].rules == 0, "no selection with N = 0");
    spy_expect(log[10].start == restart_start && log[10].every == 0,
               "event 10 takes N from before the write");
    spy_expect(log[11].rules == 0 && log[12].rules == 0 && log[13].kept,
               "third event after the restart kept");
  endtask

  // link errors select, a disabled link's words stay out of the raw section
  task automatic test_spy_link_error();
    tb_event events[$];
    tb_event event_item;
    int unsigned counts[3];
    spy_event log[$];
    spy_begin();
    spy_set_link_enable(LinkEnReset[NumLinks-1:0] & ~24'h001000);
    spy_configure(4'b0100, '0, 0);
    start_run();

    events.push_back(spy_small_event(random_tag()));
    event_item = spy_small_event(random_tag());
    event_item.set_fault(3, FAULT_BAD_CRC);
    events.push_back(event_item);
    spy_gap(events, SpyGapSlots);
    event_item = spy_small_event(random_tag());
    void'(event_item.add_stub(20, 50, gen.noise_word()));
    event_item.set_fault(20, FAULT_CORRUPT_LAST);
    events.push_back(event_item);
    event_item = spy_small_event(random_tag());
    event_item.set_fault(7, FAULT_SPURIOUS_HEADER);
    events.push_back(event_item);
    spy_gap(events, SpyGapSlots);
    events.push_back(spy_small_event(random_tag()));
    event_item = spy_small_event(random_tag());
    event_item.set_fault(0, FAULT_WRONG_TAG);
    event_item.set_fault(12, FAULT_BAD_CRC);
    events.push_back(event_item);
    spy_gap(events, 2);
    spy_send(events);
    wait_events(6);
    spy_finish(counts);
    spy_history(6, log);

    spy_expect(log[0].rules == 0 && log[4].rules == 0, "clean events selected");
    spy_expect(log[1].kept && log[2].kept && log[5].kept, "link errors kept");
    spy_expect(log[3].busy_drop, "link error dropped as busy");
    spy_expect(log[5].out.link_err == 24'h000001, "disabled link left out of the error mask");
    spy_expect(counts[0] == 3, "three records compared with the links");
  endtask

  // budget and port truncation and a page drop select late, kept without raw words
  task automatic test_spy_truncation();
    tb_event events[$];
    tb_event event_item;
    int unsigned counts[3];
    spy_event log[$];
    int unsigned flooded;
    int unsigned clean;
    bit dropped_kept;
    spy_begin();
    spy_configure(4'b1000, '0, 0);
    sb.on_time_check = 1'b0;
    trk_sink.set_mode(SINK_LOW);
    start_run();

    for (int unsigned index = 0; index < 12; index++) begin
      if (index == 3 || index == 10) begin
        events.push_back(spy_flood_event(random_tag()));
      end else if (index == 6) begin
        events.push_back(spy_port_event(random_tag()));
      end else begin
        events.push_back(spy_clean_event(random_tag()));
      end
    end
    spy_gap(events, 2);
    spy_send(events);

    // the pages of events 0 to 7 stay full until event 8 has been dropped
    spy_wait_started(1);
    spy_wait_cycle(spy_slot_start(8) + WinFormat + 10);
    trk_sink.set_mode(SINK_HIGH);
    spy_finish(counts);
    spy_history(9, log);

    flooded = 0;
    clean = 0;
    dropped_kept = 1'b0;
    foreach (sb.spy.log[index]) begin
      spy_event item;
      item = sb.spy.log[index];
      if (item.out.flags.router_budget && item.kept && !item.raw) flooded++;
      if (item.rules == 0) clean++;
      if (item.page_drop && item.kept && !item.raw) dropped_kept = 1'b1;
    end
    spy_expect(log[8].page_drop, "event 8 dropped by the page rule");
    spy_expect(dropped_kept, "page drop kept");
    spy_expect(flooded >= 1, "budget truncation kept");
    spy_expect(log[6].out.flags.router_port && log[6].rules[SpyRuleTruncation],
               "port truncation selected");
    spy_expect(log[8].out.flags == '0 && log[9].rules == 0, "page drop alone selects event 8");
    spy_expect(clean >= 6, "events without truncation left alone");
  endtask

  // every event selected while the first record is held, and the interrupt on the drops
  task automatic test_spy_busy_drops();
    tb_event events[$];
    logic [TagW-1:0] tag;
    int unsigned counts[3];
    spy_event log[$];
    int unsigned busy;
    spy_begin();
    reg_write(RegIrqEnable, 32'(1 << IrqSpyDrop));
    tag = 12'hB0B;
    spy_configure(4'b0011, tag, 1);
    start_run();

    repeat (4) events.push_back(spy_small_event(spy_other_tag(tag)));
    events.push_back(spy_small_event(tag));
    repeat (7) events.push_back(spy_small_event(spy_other_tag(tag)));
    spy_gap(events, SpyGapSlots);
    repeat (4) events.push_back(spy_small_event(spy_other_tag(tag)));
    spy_send(events);

    // event 0 holds the buffer from cycle 88 until its record has left
    spy_wait_started(1);
    spy_wait_cycle(spy_slot_start(0) + 200);
    spy_check_status("while event 0 is held");
    if (sb.spy.status(apb.last_done) != 32'h0000_0001) fail("event 0 not held at cycle 200");

    // drops of events 1 and 2 set the interrupt, cleared between two early decisions
    spy_wait_cycle(spy_slot_start(2) + 40);
    reg_check(RegIrqStatus, sb.expected_irq_status(), "IRQ_STATUS after spy drops");
    if (irq !== 1'b1 || !sb.expected_irq()) fail("irq_o low after spy drops");
    reg_write(RegIrqStatus, 32'(1 << IrqSpyDrop));
    wait_cycles(2);
    reg_check(RegIrqStatus, sb.expected_irq_status(), "IRQ_STATUS after clearing the spy bit");
    if (irq !== 1'b0) fail("irq_o high after clearing the spy bit");
    spy_wait_cycle(spy_slot_start(3) + 40);
    if (irq !== 1'b1) fail("irq_o low after the next spy drop");
    spy_finish(counts);
    spy_history(13, log);

    busy = 0;
    foreach (sb.spy.log[index]) busy += sb.spy.log[index].busy_drop;
    spy_expect(log[0].kept && log[0].raw, "event 0 kept");
    spy_expect(log[4].rules == 4'b0011, "tag and every rule on event 4");
    spy_expect(busy >= 8, "busy drops of the events that follow");
    spy_expect(log[12].kept, "event after the gap kept");
  endtask

  // a full event with 1,915 raw words is a size drop, one with 1,914 fits
  task automatic test_spy_size_drop();
    tb_event events[$];
    tb_event over;
    tb_event exact;
    logic [TagW-1:0] tag;
    int unsigned counts[3];
    spy_event log[$];
    int unsigned plain;
    spy_begin();
    tag = 12'h7E1;
    spy_configure(4'b1001, tag, 0);
    start_run();

    // the extra headers fall in cycles that already carry stubs on every link, so no map word is added
    plain = spy_raw_size(full_event(16));
    if (plain != 1848) fail($sformatf("a full event has %0d raw words by the bench", plain));
    over  = spy_full_event(tag, SpyRawLimit - 1848 + 1);
    exact = spy_full_event(tag, SpyRawLimit - 1848);
    if (spy_raw_size(over) != SpyRawLimit + 1 || spy_raw_size(exact) != SpyRawLimit)
      fail("full events with extra headers miss the raw limit");

    events.push_back(over);
    spy_gap(events, SpyGapSlots + 2);
    events.push_back(exact);
    events.push_back(spy_small_event(tag));
    spy_gap(events, 2);
    spy_send(events);
    wait_events(3);
    spy_finish(counts);
    spy_history(3, log);

    spy_expect(log[0].size_drop && log[0].kept && !log[0].raw,
               "size drop kept late without raw words");
    spy_expect(log[1].kept && log[1].raw && log[1].raw_count == SpyRawLimit,
               "record of 1,914 raw words kept");
    spy_expect(log[1].segments() >= 31, "full record in 31 segments or more");
    spy_expect(log[2].busy_drop, "selection behind the full record dropped as busy");
    spy_expect(sb.spy.size_drops == 1 && counts[0] == 1, "one size drop, one raw record compared");
  endtask

  // long readout stalls with every rule on every event
  task automatic test_spy_backpressure();
    tb_event events[$];
    tb_event event_item;
    int unsigned counts[3];
    spy_event log[$];
    spy_begin();
    reg_write(RegIrqEnable, 32'h18);
    spy_configure(4'b1111, 12'h0AA, 1);
    ro_sink.set_stretch(1500, 4000, 30, 150);
    ro_sink.level = 1'b1;
    ro_sink.set_mode(SINK_STRETCH);
    start_run();

    for (int unsigned index = 0; index < 30; index++) begin
      event_item = index % 7 == 3 ? spy_flood_event(random_tag()) : spy_small_event(random_tag());
      if (index % 5 == 1) event_item.set_fault(urange(0, NumLinks - 1), FAULT_BAD_CRC);
      if (index == 20) event_item.tag = 12'h0AA;
      events.push_back(event_item);
    end
    spy_send(events);

    spy_wait_started(1);
    spy_wait_cycle(spy_slot_start(0) + 300);
    spy_check_status("while event 0 is held");
    spy_finish(counts);
    spy_history(1, log);

    spy_expect(sb.expected_counter(CntReadoutDrop) >= 1, "readout records dropped");
    spy_expect(sb.spy.sent >= 2 && sb.spy.busy_drops >= 10, "records kept and selections dropped");
    spy_expect(spy_low_longest >= 1500, "readout stall of 1,500 cycles or more");
    spy_expect(log[0].kept && log[0].raw, "event 0 kept");
  endtask

  // records word for word against the links, the track sink and the readout records
  task automatic test_spy_compare();
    tb_event events[$];
    tb_event event_item;
    int unsigned counts[3];
    spy_begin();
    spy_set_link_enable(LinkEnReset[NumLinks-1:0] & ~24'h000200);
    spy_configure(4'b1110, '0, 1);
    sb.on_time_check = 1'b0;
    trk_sink.percent = 70;
    trk_sink.set_mode(SINK_RANDOM);
    ro_sink.percent = 60;
    ro_sink.set_mode(SINK_RANDOM);
    start_run();

    for (int unsigned block = 0; block < 3; block++) begin
      for (int unsigned index = 0; index < 8; index++) begin
        event_item = index == 4 ? spy_flood_event(random_tag()) :
            track_event(urange(1, 6), urange(10, 60));
        randomize_framing(event_item);
        if (index == 2) event_item.set_fault(urange(0, NumLinks - 1), FAULT_BAD_CRC);
        if (index == 6) event_item.set_fault(urange(0, NumLinks - 1), FAULT_SPURIOUS_TRAILER);
        events.push_back(event_item);
      end
      spy_gap(events, SpyGapSlots);
    end
    spy_send(events);
    wait_events(24);
    spy_finish(counts);

    spy_expect(counts[0] >= 3, "three records compared with the links");
    spy_expect(counts[1] >= 3, "three track sections compared with the track sink");
    spy_expect(counts[2] >= 3, "three records compared with the readout records");
  endtask

  // The readout stream stalls at random with spy of every event in the second run only.
  task automatic spy_isolation_run(tb_event events[$], bit spy_on, output track_beat_t beats[$],
                                   output int unsigned kept, output int unsigned drops);
    int unsigned counts[3];
    spy_begin();
    isolation_beats.delete();
    trk_sink.set_mode(SINK_HIGH);
    if (spy_on) begin
      spy_configure(4'b1111, events[0].tag, 1);
      ro_sink.set_stretch(1, 3000, 1, 300);
      ro_sink.set_mode(SINK_STRETCH);
    end else begin
      ro_sink.set_mode(SINK_HIGH);
    end
    start_run();
    isolation_capture = 1'b1;
    spy_send(events);

    // one stall of thousands of cycles early on, with the fifo and the spy buffer full behind it
    if (spy_on) begin
      ro_sink.set_mode(SINK_LOW);
      spy_wait_started(1);
      wait_cycles(LatencyCycles + urange(2000, 2500));
      ro_sink.set_mode(SINK_STRETCH);
    end
    spy_wait_events(events.size());
    spy_finish(counts);
    isolation_capture = 1'b0;
    beats = isolation_beats;
    kept = sb.spy.sent;
    drops = sb.spy.busy_drops + sb.spy.size_drops;
  endtask

  task automatic test_spy_isolation();
    tb_event events[$];
    track_beat_t free[$];
    track_beat_t spied[$];
    int unsigned count;
    int unsigned free_kept;
    int unsigned free_drops;
    int unsigned kept;
    int unsigned drops;

    if (!$value$plusargs("EVENTS=%d", count)) count = SpyEvents;
    for (int unsigned index = 0; index < count; index++) begin
      tb_event event_item;
      event_item = index % 9 == 4 ? spy_flood_event(random_tag()) :
          track_event(urange(1, 8), urange(5, 40));
      randomize_framing(event_item);
      if (index % 6 == 2) event_item.set_fault(urange(0, NumLinks - 1), FAULT_BAD_CRC);
      events.push_back(event_item);
    end
    watchdog = cycle + DefaultWatchdog + 8 * SlotCycles * count;

    spy_isolation_run(events, 1'b0, free, free_kept, free_drops);
    spy_isolation_run(events, 1'b1, spied, kept, drops);

    if (free_kept != 0 || free_drops != 0) fail("spy capture active without its rules");
    spy_expect(kept >= 2 && drops >= 1, "records kept and dropped under stalls");
    spy_expect(spy_low_longest >= 2000, "readout stall of thousands of cycles");
    if (free.size() != spied.size())
      fail($sformatf("%0d track words without spy, %0d with spy and stalls", free.size(),
                     spied.size()));
    foreach (free[index]) begin
      if (spied[index] != free[index])
        fail($sformatf(
             "track word %0d: %032h last %0d at %0d without spy, %032h last %0d at %0d with spy",
             index,
             free[index].data,
             free[index].last,
             free[index].offset,
             spied[index].data,
             spied[index].last,
             spied[index].offset
             ));
    end
    $display("spy isolation: %0d events, %0d track words equal, %0d spy records, %0d drops, %s %0d",
             count, free.size(), kept, drops, "longest readout stall", spy_low_longest);
  endtask

  // the count of rule 1 runs on while bit 1 is clear and restarts only on a selection or a write
  task automatic test_spy_every_hold();
    tb_event events[$];
    int unsigned counts[3];
    spy_event log[$];
    spy_begin();
    spy_configure(4'b0000, '0, 3);
    start_run();

    for (int unsigned index = 0; index < 11; index++) begin
      events.push_back(spy_small_event(random_tag()));
      spy_gap(events, 2);
    end
    spy_gap(events, SpyGapSlots);
    events.push_back(spy_small_event(random_tag()));
    spy_gap(events, 2);
    spy_send(events);

    spy_wait_started(2);
    spy_write(RegSpyCtrl, 32'h2);
    spy_wait_started(5);
    spy_write(RegSpyCtrl, 32'h0);
    spy_wait_started(8);
    spy_write(RegSpyCtrl, 32'h2);
    spy_wait_started(10);
    spy_write(RegSpyEvery, 32'h2);
    spy_wait_events(12);
    spy_finish(counts);
    spy_history(12, log);

    spy_expect(log[2].kept && log[2].rules == 4'b0010, "third event kept once bit 1 is set");
    foreach (log[index]) begin
      if (index == 2 || index == 11) continue;
      spy_expect(log[index].rules == 0, $sformatf("event %0d not selected", index));
    end
    spy_expect(log[11].kept && log[11].rules == 4'b0010, "second event after the write kept");
    spy_expect(counts[0] == 2, "two records compared with the links");
  endtask

  // a link enabled in mid-event gives raw words from the cycle after the write only
  task automatic test_spy_link_enable();
    tb_event events[$];
    tb_event event_item;
    logic [TagW-1:0] tag;
    int unsigned counts[3];
    spy_event log[$];
    longint unsigned from;
    spy_begin();
    tag = 12'h2D4;
    spy_set_link_enable(LinkEnReset[NumLinks-1:0] & ~24'h001008);
    spy_configure(4'b0001, tag, 0);
    start_run();

    event_item = spy_small_event(tag);
    for (int unsigned cycle = 10; cycle < 66; cycle += 2) void'(event_item.add_stub(12, cycle, gen.noise_word()));
    events.push_back(event_item);
    spy_gap(events, SpyGapSlots);
    event_item = spy_small_event(tag);
    for (int unsigned cycle = 10; cycle < 66; cycle += 2) void'(event_item.add_stub(12, cycle, gen.noise_word()));
    events.push_back(event_item);
    spy_gap(events, 2);
    spy_send(events);

    spy_wait_started(1);
    spy_wait_cycle(spy_slot_start(0) + 30);
    spy_set_link_enable(LinkEnReset[NumLinks-1:0] & ~24'h000008);
    from = spy_enable_from[spy_enable_from.size()-1] - spy_slot_start(0);
    spy_wait_events(2);
    spy_finish(counts);
    spy_history(2, log);

    spy_expect(from > 10 && from < 60, "link 12 enabled between its stubs");
    spy_expect(log[0].kept && log[0].raw && log[1].kept && log[1].raw, "both events kept");
    spy_expect(counts[0] == 2, "two records compared with the links");
  endtask

  // reset while a spy segment is sent, an access in the first cycle after it, and capture again
  task automatic test_spy_reset();
    tb_event events[$];
    tb_event none[$];
    tb_apb_request item;
    longint unsigned first_live;
    logic [ApbDataW-1:0] value;
    logic [ApbAddrW-1:0] cleared[7] = '{RegSpyCtrl, RegSpyTag, RegSpyEvery, RegSpyStatus, CntSpySent,
                                        CntSpyBusy, CntSpySize};
    int unsigned counts[3];
    int unsigned waited;
    spy_begin();
    reg_write(RegIrqEnable, 32'(1 << IrqSpyDrop));
    spy_configure(4'b1111, 12'h123, 1);
    ro_sink.percent = 40;
    ro_sink.set_mode(SINK_RANDOM);
    start_run();
    repeat (16) events.push_back(spy_small_event(random_tag()));
    spy_send(events);

    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!(sb.spy_packet && sb.spy.position > 3 && irq) && waited < 20000);
    if (waited >= 20000) fail("no spy segment on the stream with the drop interrupt to reset in");

    rst_ni <= 1'b0;
    wait_cycles(3);
    release_reset(none, first_live);
    spy_sent.delete();
    ro_packets.delete();
    trk_packets.delete();
    spy_enable_from.delete();
    spy_enable_value.delete();
    spy_link_enable = LinkEnReset[NumLinks-1:0];
    @(posedge clk_i);
    item = new();
    item.write = 1'b0;
    item.address = RegSpyStatus;
    apb.transfer(item);
    if (item.done_cycle != first_live + 1)
      fail($sformatf("SPY_STATUS read set up after reset completes at %0d, reset ends at %0d",
                     item.done_cycle, first_live));
    if (item.error || item.rdata !== '0)
      fail($sformatf("SPY_STATUS reads %08h err %0d in the first cycle after reset", item.rdata,
                     item.error));
    foreach (cleared[index]) begin
      spy_read(cleared[index], value);
      if (value !== '0) fail($sformatf("%04h reads %08h after reset", cleared[index], value));
    end
    reg_check(RegIrqStatus, '0, "IRQ_STATUS after reset");
    reg_check(RegIrqEnable, '0, "IRQ_ENABLE after reset");
    if (irq !== 1'b0) fail("irq_o high after reset");

    // capture resumes
    ro_sink.set_mode(SINK_HIGH);
    spy_configure(4'b0111, 12'h123, 2);
    start_run();
    events.delete();
    repeat (4) events.push_back(spy_small_event(random_tag()));
    spy_gap(events, SpyGapSlots);
    repeat (2) events.push_back(spy_small_event(random_tag()));
    spy_gap(events, 2);
    spy_send(events);
    wait_events(6);
    spy_finish(counts);
    spy_expect(counts[0] >= 2 && sb.spy.busy_drops >= 1, "records and drops after reset");
  endtask

  // five L3 stubs of region 2 on links 0 to 4 in one cycle, one more than the port limit
  function automatic void spy_add_port_stubs(tb_event event_item);
    int unsigned first;
    first = urange(1, LastCycle - 1);
    for (int unsigned step = 0; step < LastCycle - 1; step++) begin
      int unsigned at_cycle;
      bit free;
      at_cycle = 1 + (first - 1 + step) % (LastCycle - 1);
      free = 1'b1;
      for (int unsigned link = 0; link <= PortLimit; link++) free &= !event_item.used[link][at_cycle];
      if (!free) continue;
      for (int unsigned link = 0; link <= PortLimit; link++) begin
        void'(event_item.add_stub(link, at_cycle, gen.stub_word(
            2, DefaultConsts.radius[2], 2 * RegionSpan + RegionSpan / 2 + 9 * link, 150 * link - 300
        )));
      end
      return;
    end
    fail("no cycle with links 0 to 4 free for the port truncation stubs");
  endfunction

  // 40 chains that give 39 tracks or more after the caps
  function automatic tb_event spy_heavy_event(int unsigned noise, bit port_stubs);
    tb_event event_item;
    gct_model_pkg::slot_out out;
    for (int attempt = 0; attempt < 50; attempt++) begin
      event_item = track_event(40, noise);
      if (port_stubs) spy_add_port_stubs(event_item);
      out = preview_event(event_item, build_defaults());
      if (out.tracks >= 39) return event_item;
    end
    fail("no event of 40 chains gives 39 tracks");
    return event_item;
  endfunction

  // SPY_STATUS, and SPY_SENT and SPY_BUSY against the model when no record ends and no decision
  // falls in the reads
  task automatic spy_check_progress(ref int unsigned judged);
    logic [ApbDataW-1:0] sent;
    logic [ApbDataW-1:0] busy;
    longint unsigned from;
    bit quiet;
    spy_check_status("while events run");
    from = apb.last_done;
    spy_read(CntSpySent, sent);
    spy_read(CntSpyBusy, busy);
    quiet = 1'b1;
    for (longint unsigned at = from - 2; at <= apb.last_done; at++) begin
      quiet &= sb.spy.status(at) == 0;
      quiet &= (at - sb.state.align_cycle) % SlotCycles != 0;
      quiet &= (at - sb.state.align_cycle) % SlotCycles != SpyEarlySlotCycle;
    end
    if (!quiet) return;
    if (sent !== 32'(sb.expected_counter(CntSpySent)) || busy !== 32'(sb.expected_counter(CntSpyBusy)))
      fail($sformatf(
           "SPY_SENT %0d and SPY_BUSY %0d at cycle %0d, expected %0d and %0d",
           sent,
           busy,
           apb.last_done,
           sb.expected_counter(CntSpySent),
           sb.expected_counter(CntSpyBusy)
           ));
    judged++;
  endtask

  // events sent with both streams always ready, the spy registers read once per slot
  task automatic spy_run_ready(tb_event events[$], output int unsigned judged);
    int unsigned counts[3];
    logic [ApbDataW-1:0] value;
    judged = 0;
    watchdog = cycle + DefaultWatchdog + 8 * SlotCycles * events.size();
    spy_leave_check = 1'b1;
    spy_send(events);
    spy_wait_started(1);
    for (int unsigned slot = 0; slot < events.size() + 20; slot++) begin
      spy_wait_cycle(spy_slot_start(slot) + 40);
      spy_check_progress(judged);
    end
    spy_finish(counts);
    spy_read(RegSpyStatus, value);
    if (value !== '0) fail($sformatf("SPY_STATUS reads %08h after the drain", value));
    spy_expect(counts[1] == sb.spy.sent, "every record compared with the track sink");
    spy_expect(sb.expected_counter(CntReadoutDrop) == 0, "no readout record dropped");
  endtask

  // Most events selected late by a port truncation and kept without raw words, with an event of
  // 39 tracks or more in slot 2 and every fifth slot after it.
  task automatic test_spy_track_section();
    tb_event events[$];
    tb_event event_item;
    int unsigned count;
    int unsigned judged;
    int unsigned heavy;
    int unsigned last_kept;
    spy_begin();
    trk_sink.set_mode(SINK_HIGH);
    ro_sink.set_mode(SINK_HIGH);
    spy_configure(4'b1000, '0, 0);
    start_run();

    if (!$value$plusargs("EVENTS=%d", count)) count = SpyWholeEvents;
    for (int unsigned index = 0; index < count; index++) begin
      bit port_stubs;
      port_stubs = urange(0, 4) != 0;
      if (index % 5 == 2) begin
        event_item = spy_heavy_event(urange(0, 200), port_stubs || index == 2);
      end else begin
        event_item = track_event(urange(0, 40), urange(0, 200));
        if (port_stubs) spy_add_port_stubs(event_item);
      end
      events.push_back(event_item);
    end
    spy_run_ready(events, judged);

    heavy = 0;
    last_kept = 0;
    foreach (sb.spy.log[index]) begin
      spy_event item;
      item = sb.spy.log[index];
      if (item.kept && item.tracks >= 39) heavy++;
      if (item.kept) last_kept = index;
    end
    spy_expect(heavy >= 1, "a record of 39 tracks or more kept");
    spy_expect(sb.spy.sent >= count / 4, "a record kept every few events");
    spy_expect(last_kept + 6 >= count, "records kept up to the last events");
    spy_expect(judged >= count / 4, "spy counters judged in a quarter of the slots");
    $display("spy track section: %0d events, %0d records of 39 tracks or more, %0d counter reads",
             count, heavy, judged);
  endtask

  // Every rule and every third event on events of up to 1,500 pile-up stubs, records kept with
  // raw words of up to about 1,800, and an event of 39 tracks or more in slot 2.
  task automatic test_spy_every_full();
    tb_event events[$];
    tb_event event_item;
    int unsigned count;
    int unsigned judged;
    int unsigned raw;
    logic [TagW-1:0] tag;
    if (!$value$plusargs("EVENTS=%d", count)) count = SpyFullEvents;
    if (count < 3) fail("spy_every_full needs three events or more");
    for (int unsigned index = 0; index < count; index++) begin
      if (index == 2) event_item = spy_heavy_event(urange(0, 200), 1'b0);
      else event_item = track_event(urange(0, 40), urange(0, 1500));
      events.push_back(event_item);
    end

    // the tag of the last event, so that no earlier tag match takes the buffer from event 2
    tag = events[count-1].tag;
    for (int unsigned index = 0; index < count - 1; index++) begin
      if (events[index].tag == tag) events[index].tag = spy_other_tag(tag);
    end
    spy_begin();
    trk_sink.set_mode(SINK_HIGH);
    ro_sink.set_mode(SINK_HIGH);
    spy_configure(4'b1111, tag, 3);
    start_run();
    spy_run_ready(events, judged);

    raw = 0;
    foreach (sb.spy.log[index]) raw += sb.spy.log[index].kept && sb.spy.log[index].raw;
    spy_expect(sb.spy.log[2].kept && sb.spy.log[2].raw && sb.spy.log[2].tracks >= 39,
               "event 2 kept with raw words and 39 tracks or more");
    spy_expect(raw >= count / 40, "records with raw words kept");
    $display("spy every full: %0d events, %0d records with raw words, %0d without, %0d counter reads",
             count, raw, spy_kept(1'b0), judged);
  endtask
