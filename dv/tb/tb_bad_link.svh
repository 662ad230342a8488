  // bad-link isolation tests

  // the event generator puts L1 and L3 on link 3r, L2 and L4 on 3r + 1, L5 and L6 on 3r + 2
  localparam int unsigned BadLinkGroups = 3;
  localparam int unsigned BadLinkReadPosition = 36;
  localparam int unsigned BadLinkTailSlots = LatencyCycles / SlotCycles + 3;

  // values are the cause numbers of the link counters
  typedef enum int unsigned {
    BAD_TAG,
    BAD_CRC,
    BAD_FRAME
  } bad_kind_e;

  // what one run leaves at the ports and in the registers
  class tb_bad_run;
    tb_rules_pkg::tb_port_event tracks[$];
    tb_rules_pkg::tb_port_record records[$];
    logic [LinkCauses-1:0] seen[$];
    int unsigned hits;
    logic [ApbDataW-1:0] reads[$][LinkCauses];
    logic [ApbDataW-1:0] counters[int unsigned];
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] irq_status;
    logic [ApbDataW-1:0] event_count;
  endclass

  // port capture

  bit bad_watch;
  bit bad_failing;
  bad_kind_e bad_kind;
  int unsigned bad_link;
  logic [TagW-1:0] bad_tags[$];
  tb_bad_run bad_result;
  tb_rules_pkg::tb_port_event bad_open;
  logic [ReadoutW-1:0] bad_ro_words[$];
  bit bad_started;
  longint unsigned bad_origin;
  logic [LinkCauses-1:0] bad_causes;
  logic [31:0] bad_crc;
  bit bad_trailer;
  bit cover_bad_tag;
  bit cover_bad_crc;
  bit cover_bad_frame;

  // link checks of the bad link, written from the link rules of the interface specification
  function automatic void bad_link_cycle(longint unsigned position, int unsigned slot);
    logic header;
    logic trailer;
    header  = link_frame_valid[bad_link] && link_frame_kind[bad_link] == FRAME_HEADER;
    trailer = link_frame_valid[bad_link] && link_frame_kind[bad_link] == FRAME_TRAILER;

    if (position == 0) begin
      bad_causes  = '0;
      bad_crc     = CrcInitial;
      bad_trailer = 1'b0;
      if (!header || link_frame[bad_link][TagW-1:0] != bad_tags[slot]) bad_causes[0] = 1'b1;
      if (header) bad_crc = crc_update(bad_crc, 64'(link_frame[bad_link]), HeaderBits);
    end else if (header) begin
      bad_causes[2] = 1'b1;
    end

    if (link_stub_valid[bad_link]) begin
      if (bad_trailer) bad_causes[2] = 1'b1;
      else bad_crc = crc_update(bad_crc, link_stub[bad_link], StubBits);
    end

    if (trailer) begin
      if (bad_trailer) bad_causes[2] = 1'b1;
      else if (link_frame[bad_link] != bad_crc) bad_causes[1] = 1'b1;
      bad_trailer = 1'b1;
    end

    if (position == LastCycle) begin
      if (!bad_trailer) bad_causes[2] = 1'b1;
      bad_result.seen.push_back(bad_causes);
    end
  endfunction

  always @(posedge clk_i) begin
    int unsigned headers;
    cover_bad_tag   <= 1'b0;
    cover_bad_crc   <= 1'b0;
    cover_bad_frame <= 1'b0;
    if (!rst_ni || !bad_watch) begin
      bad_started = 1'b0;
      bad_open = null;
      bad_ro_words.delete();
    end else begin
      // slot 0 starts at the first majority of headers
      headers = 0;
      for (int unsigned link = 0; link < NumLinks; link++) begin
        if (link_frame_valid[link] && link_frame_kind[link] == FRAME_HEADER) headers++;
      end
      if (!bad_started && headers >= AlignCfgReset[4:0]) begin
        bad_started = 1'b1;
        bad_origin  = cycle;
      end
      if (bad_started && (cycle - bad_origin) / SlotCycles < bad_tags.size())
        bad_link_cycle((cycle - bad_origin) % SlotCycles, int'((cycle - bad_origin) / SlotCycles));

      // track stream, the cover counts events that left flagged after their failure was seen
      if (trk_tvalid && trk_tready) begin
        if (bad_open == null) bad_open = new();
        bad_open.words.push_back(trk_tdata);
        if (bad_open.words.size() == 1) begin
          header_word_t header;
          header = trk_tdata;
          if (bad_failing && header.link_err[bad_link] && header.number < bad_result.seen.size() &&
              bad_result.seen[header.number][bad_kind]) begin
            bad_result.hits++;
            case (bad_kind)
              BAD_TAG:   cover_bad_tag <= 1'b1;
              BAD_CRC:   cover_bad_crc <= 1'b1;
              BAD_FRAME: cover_bad_frame <= 1'b1;
              default:   ;
            endcase
          end
        end
        if (trk_tlast) begin
          bad_result.tracks.push_back(bad_open);
          bad_open = null;
        end
      end

      // readout stream
      if (ro_tvalid && ro_tready) begin
        bad_ro_words.push_back(ro_tdata);
        if (ro_tlast) begin
          tb_rules_pkg::tb_port_record item;
          item = new();
          if (bad_ro_words.size() != ReadoutRecordWords)
            fail($sformatf("readout record of %0d words", bad_ro_words.size()));
          foreach (item.words[index]) item.words[index] = bad_ro_words[index];
          bad_result.records.push_back(item);
          bad_ro_words.delete();
        end
      end
    end
  end

  `GCT_COVER(cover_bad_link_tag, cover_bad_tag)
  `GCT_COVER(cover_bad_link_crc, cover_bad_crc)
  `GCT_COVER(cover_bad_link_frame, cover_bad_frame)

  // stimulus

  function automatic int unsigned bad_trailer_cycle(tb_event item, int unsigned link);
    int unsigned last;
    int unsigned trailer;
    last = 1;
    foreach (item.stubs[index]) begin
      if (item.stubs[index].link == link && item.stubs[index].cycle > last)
        last = item.stubs[index].cycle;
    end
    trailer = last + item.trailer_delay[link];
    return trailer > LastCycle ? LastCycle : trailer;
  endfunction

  // the link keeps its header and trailer cycles and sends no stub
  function automatic void bad_strip(tb_event item, int unsigned link);
    int unsigned trailer;
    trailer = bad_trailer_cycle(item, link);
    for (int index = item.stubs.size() - 1; index >= 0; index--) begin
      if (item.stubs[index].link == link) item.stubs.delete(index);
    end
    for (int unsigned cycle = 0; cycle < SlotCycles; cycle++) item.used[link][cycle] = 1'b0;
    item.load[link] = 0;
    item.trailer_delay[link] = trailer - 1;
  endfunction

  function automatic void bad_fault(tb_event item, int unsigned index, int unsigned link,
                                    bad_kind_e kind);
    fault_e frame_faults[4] = '{
        FAULT_NO_TRAILER,
        FAULT_SPURIOUS_HEADER,
        FAULT_SPURIOUS_TRAILER,
        FAULT_STUB_AFTER_TRAILER
    };
    case (kind)
      BAD_TAG: item.set_fault(link, FAULT_WRONG_TAG);
      BAD_CRC: item.set_fault(link, index % 2 ? FAULT_CORRUPT_LAST : FAULT_BAD_CRC);
      default: item.set_fault(link, frame_faults[index%4]);
    endcase
  endfunction

  // the same random header bits, trailer delays and idle cycles in every list
  function automatic void bad_framing(tb_event lists[3][$]);
    foreach (lists[0][index]) begin
      for (int unsigned link = 0; link < NumLinks; link++) begin
        logic [31:TagW] upper;
        int unsigned delay;
        bit idle;
        int unsigned at_cycle;
        int unsigned count;
        upper = (32 - TagW)'(urange(0, (1 << (32 - TagW)) - 1));
        delay = urange(0, 3) == 0 ? urange(1, 20) : 0;
        idle = urange(0, 5) == 0;
        at_cycle = urange(0, 40);
        count = urange(1, 8);
        foreach (lists[list]) begin
          lists[list][index].header_upper[link]  = upper;
          lists[list][index].trailer_delay[link] = delay;
          if (idle) lists[list][index].insert_idle(link, at_cycle, count);
        end
      end
    end
  endfunction

  function automatic gct_model_pkg::slot_in bad_slot(tb_event item);
    gct_model_pkg::slot_in slot;
    slot = new();
    slot.enable = LinkEnReset[NumLinks-1:0];
    slot.threshold = AlignCfgReset[4:0];
    for (int unsigned link = 0; link < NumLinks; link++) begin
      link_cycle_t line[$];
      item.frame_of(link).expand(line);
      for (int unsigned cycle = 0; cycle < SlotCycles; cycle++) begin
        slot.stub_valid[link][cycle] = line[cycle].stub_valid;
        slot.stub[link][cycle] = line[cycle].stub;
        slot.frame_valid[link][cycle] = line[cycle].frame_valid;
        slot.frame_kind[link][cycle] = line[cycle].frame_kind;
        slot.frame[link][cycle] = line[cycle].frame;
      end
    end
    return slot;
  endfunction

  // events whose words, by the reference model, change when the link passes with its stubs
  function automatic int unsigned bad_changed(tb_event whole[$], tb_event quiet[$]);
    gct_model_pkg::gct_model with_stubs;
    gct_model_pkg::gct_model without;
    int unsigned changed;
    with_stubs = new();
    without = new();
    with_stubs.align();
    without.align();
    changed = 0;
    foreach (whole[index]) begin
      gct_model_pkg::slot_out kept;
      gct_model_pkg::slot_out left;
      kept = with_stubs.run_slot(bad_slot(whole[index]));
      left = without.run_slot(bad_slot(quiet[index]));
      if (kept.words.size() != left.words.size()) begin
        changed++;
        continue;
      end
      foreach (kept.words[word]) begin
        if (kept.words[word] != left.words[word]) begin
          changed++;
          break;
        end
      end
    end
    return changed;
  endfunction

  // one run from reset, with the link's counters read once a slot until the last event is out
  task automatic bad_run(tb_event events[$], bit failing, output tb_bad_run result);
    int unsigned slots;
    apply_reset();
    result = new();
    bad_result = result;
    bad_failing = failing;
    bad_tags.delete();
    foreach (events[index]) bad_tags.push_back(events[index].tag);
    bad_watch = 1'b1;
    start_run();
    send_all(events);

    slots = events.size() + BadLinkTailSlots;
    for (int unsigned slot = 0; slot < slots; slot++) begin
      logic [ApbDataW-1:0] values[LinkCauses];
      wait_slot_cycle(BadLinkReadPosition);
      for (int unsigned cause = 0; cause < LinkCauses; cause++) begin
        reg_read(CntLinkBase + 16 * bad_link + 4 * cause, values[cause]);
      end
      result.reads.push_back(values);
    end

    drain();
    bad_counters(result);
    check_status();
    reg_read(RegStatus, result.status);
    reg_read(RegIrqStatus, result.irq_status);
    reg_read(RegEventCount, result.event_count);
    bad_watch = 1'b0;
    @(posedge clk_i);
  endtask

  // every counter that check_counters reads, against the model and kept for the other run
  task automatic bad_counters(tb_bad_run result);
    logic [ApbAddrW-1:0] addresses[$];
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
    addresses.push_back(CntPageDrop);
    addresses.push_back(CntReadoutDrop);
    addresses.push_back(CntUnrouted);
    addresses.push_back(CntReadoutWritten);
    foreach (addresses[index]) begin
      logic [ApbDataW-1:0] value;
      reg_read(addresses[index], value);
      if (value !== 32'(sb.expected_counter(addresses[index])))
        fail($sformatf(
             "counter %04h reads %0d, expected %0d",
             addresses[index],
             value,
             sb.expected_counter(
                 addresses[index]
             )
             ));
      result.counters[addresses[index]] = value;
    end
  endtask

  // checks

  function automatic void bad_check_flags(string run, tb_bad_run result, int unsigned events,
                                          bit failing);
    logic [NumLinks-1:0] want;
    want = '0;
    want[bad_link] = failing;
    if (result.tracks.size() != events || result.records.size() != events)
      fail($sformatf(
           "run %s: %0d events and %0d records out, expected %0d",
           run,
           result.tracks.size(),
           result.records.size(),
           events
           ));
    foreach (result.tracks[index]) begin
      header_word_t  header;
      readout_head_t head;
      header = result.tracks[index].words[0];
      head   = result.records[index].words[0];
      if (header.number != index || head.number != index)
        fail($sformatf("run %s: event %0d comes out as number %0d", run, index, header.number));
      if (header.link_err !== want || head.link_err !== want)
        fail($sformatf(
             "run %s event %0d: link error mask %06h in the header, %06h in the record, expected %06h",
             run,
             index,
             header.link_err,
             head.link_err,
             want
             ));
    end
  endfunction

  function automatic void bad_check_seen(string run, tb_bad_run result, bad_kind_e kind,
                                         bit failing);
    foreach (result.seen[index]) begin
      if (failing && !result.seen[index][kind])
        fail($sformatf(
             "run %s event %0d: the link shows no failure of the injected kind", run, index));
      if (!failing && result.seen[index] != '0)
        fail($sformatf(
             "run %s event %0d: the link shows causes %03b", run, index, result.seen[index]));
    end
  endfunction

  // the counter of the cause rises by one a slot, once for every event
  function automatic void bad_check_reads(string run, tb_bad_run result, bad_kind_e kind,
                                          int unsigned events, bit failing);
    int unsigned rises;
    int unsigned first;
    int unsigned last;
    rises = 0;
    first = 0;
    last  = 0;
    foreach (result.reads[slot]) begin
      logic [ApbDataW-1:0] value;
      logic [ApbDataW-1:0] previous;
      value = result.reads[slot][kind];
      previous = slot > 0 ? result.reads[slot-1][kind] : '0;
      if (!failing) begin
        for (int unsigned cause = 0; cause < LinkCauses; cause++) begin
          if (result.reads[slot][cause] != 0)
            fail($sformatf(
                 "run %s slot %0d: link %0d cause %0d counter reads %0d",
                 run,
                 slot,
                 bad_link,
                 cause,
                 result.reads[slot][cause]
                 ));
        end
        continue;
      end
      if (value < previous || value > previous + 1)
        fail($sformatf(
             "run %s slot %0d: link %0d cause %0d counter goes from %0d to %0d",
             run,
             slot,
             bad_link,
             kind,
             previous,
             value
             ));
      if (value == previous + 1) begin
        if (rises == 0) first = slot;
        last = slot;
        rises++;
      end
    end
    if (!failing) return;
    if (rises != events || last - first + 1 != events)
      fail($sformatf(
           "run %s: link %0d cause %0d counter rose in %0d slots from slot %0d to %0d, expected %0d in a row",
           run,
           bad_link,
           kind,
           rises,
           first,
           last,
           events
           ));
  endfunction

  // run A against run B with the link's own error bits and counters left out
  function automatic void bad_compare(tb_bad_run failing, tb_bad_run quiet);
    header_word_t  header_mask;
    readout_head_t record_mask;
    header_mask = '1;
    header_mask.link_err[bad_link] = 1'b0;
    record_mask = '1;
    record_mask.link_err[bad_link] = 1'b0;

    foreach (failing.tracks[index]) begin
      logic [TrackW-1:0] seen[$];
      logic [TrackW-1:0] want[$];
      seen = failing.tracks[index].words;
      want = quiet.tracks[index].words;
      if (seen.size() != want.size())
        fail($sformatf(
             "event %0d: %0d tracks with the link failing, %0d with it empty",
             index,
             seen.size() - 1,
             want.size() - 1
             ));
      foreach (seen[word]) begin
        logic [TrackW-1:0] mask;
        mask = word == 0 ? header_mask : '1;
        if ((seen[word] & mask) !== (want[word] & mask))
          fail($sformatf(
               "event %0d word %0d: %032h with the link failing, %032h with it empty",
               index,
               word,
               seen[word],
               want[word]
               ));
      end
      foreach (failing.records[index].words[word]) begin
        logic [ReadoutW-1:0] mask;
        mask = word == 0 ? record_mask : '1;
        if ((failing.records[index].words[word] & mask) !== (quiet.records[index].words[word] & mask))
          fail($sformatf(
               "event %0d record word %0d: %016h with the link failing, %016h with it empty",
               index,
               word,
               failing.records[index].words[word],
               quiet.records[index].words[word]
               ));
      end
    end

    foreach (failing.counters[address]) begin
      if (address >= CntLinkBase + 16 * bad_link && address < CntLinkBase + 16 * bad_link + 16)
        continue;
      if (failing.counters[address] !== quiet.counters[address])
        fail($sformatf(
             "counter %04h reads %0d with the link failing, %0d with it empty",
             address,
             failing.counters[address],
             quiet.counters[address]
             ));
    end
    if (failing.status !== quiet.status || failing.irq_status !== quiet.irq_status ||
        failing.event_count !== quiet.event_count)
      fail($sformatf(
           "STATUS %08h, IRQ_STATUS %08h, EVENT_COUNT %0d with the link failing, %08h, %08h, %0d with it empty",
           failing.status,
           failing.irq_status,
           failing.event_count,
           quiet.status,
           quiet.irq_status,
           quiet.event_count
           ));
  endfunction

  // the generator's events twice, run A with one link failing in every event, run B with the
  // link sending the same frames without stubs
  task automatic test_bad_link(bad_kind_e kind, int unsigned group);
    string path;
    tb_event lists[3][$];
    tb_event failing[$];
    tb_event quiet[$];
    tb_event whole[$];
    int unsigned changed;
    int unsigned region;
    tb_bad_run failing_run;
    tb_bad_run quiet_run;

    if (!$value$plusargs("CASE=%s", path)) fail("bad-link tests need +CASE=<stub file>");
    read_cases(path, failing);
    read_cases(path, quiet);
    read_cases(path, whole);
    lists = '{failing, quiet, whole};
    if (failing.size() == 0) fail($sformatf("no events in %s", path));
    bad_kind = kind;
    if (!$value$plusargs("REGION=%d", region))
      region = (urange(0, NumRegions - 1) + 3 * group) % NumRegions;
    if (region >= NumRegions) fail($sformatf("no region %0d", region));
    bad_link = BadLinkGroups * region + group;
    $display("link %0d, failure %s, %0d events", bad_link, kind.name(), failing.size());

    bad_framing(lists);
    foreach (failing[index]) begin
      if (failing[index].empty || failing[index].load[bad_link] == 0)
        fail($sformatf(
             "event %0d has no stub on link %0d, so the test would be void", index, bad_link));
      bad_fault(failing[index], index, bad_link, kind);
      bad_strip(quiet[index], bad_link);
    end

    // the stimulus is void unless the link's stubs matter
    changed = bad_changed(whole, quiet);
    if (changed == 0) fail($sformatf("no event changes with the stubs of link %0d", bad_link));

    bad_run(failing, 1'b1, failing_run);
    bad_run(quiet, 1'b0, quiet_run);

    bad_check_seen("A", failing_run, kind, 1'b1);
    bad_check_seen("B", quiet_run, kind, 1'b0);
    bad_check_flags("A", failing_run, failing.size(), 1'b1);
    bad_check_flags("B", quiet_run, quiet.size(), 1'b0);
    bad_check_reads("A", failing_run, kind, failing.size(), 1'b1);
    bad_check_reads("B", quiet_run, kind, quiet.size(), 1'b0);
    if (failing_run.hits != failing.size())
      fail($sformatf(
           "%0d of %0d events left flagged after a %s failure seen at the ports",
           failing_run.hits,
           failing.size(),
           kind.name()
           ));
    bad_compare(failing_run, quiet_run);
    $display(
        "link %0d %s: %0d events equal with the link failing and empty, %0d cover hits, %0d events changed by its stubs",
        bad_link, kind.name(), failing.size(), failing_run.hits, changed);
  endtask
